// ============================================================================
// jv_sync_barrier.sv : Barrier arrivals and generation counts
// ============================================================================

module jv_sync_barrier
  import jv_pkg::*;
  import jv_sync_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned N_PART  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Participants in force this cycle
    input logic [N_PART-1:0][N_TILES-1:0] members_i,

    // Arrival of one tile
    input logic              arrive_i,
    input logic [PART_W-1:0] part_i,
    input logic [ IDX_W-1:0] index_i,
    input logic [NODE_W-1:0] tile_i,

    // Tiles parked on a barrier, from the pending table
    input logic [N_TILES-1:0]             parked_i,
    input logic [N_TILES-1:0][PART_W-1:0] parked_part_i,
    input logic [N_TILES-1:0][ IDX_W-1:0] parked_index_i,

    output logic [N_PART-1:0][N_BARRIERS-1:0] complete_o,
    output logic [ GEN_W-1:0]                 gen_o
);

  localparam int unsigned SEL_W = $clog2(N_PART);

  logic [N_PART-1:0][N_BARRIERS-1:0][N_TILES-1:0] arrived;
  logic [N_PART-1:0][N_BARRIERS-1:0][  GEN_W-1:0] gen_q;
  logic [N_PART-1:0][N_BARRIERS-1:0][N_TILES-1:0] arrived_all;

  // ==========================================================================
  // Arrivals
  // ==========================================================================
  // A tile has arrived exactly while its pending entry is parked on the
  // barrier, so the arrival bits are decoded from the table and not stored.
  // A withdrawn or served entry leaves the parked state in the same edge.
  always_comb begin
    arrived = '0;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (parked_i[t] && 32'(parked_part_i[t]) < N_PART) begin
        arrived[parked_part_i[t][SEL_W-1:0]][parked_index_i[t]][t] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  // Arrivals are masked with the members in force, which drops the bit of a
  // tile that left at a switch.
  for (genvar p = 0; p < N_PART; p++) begin : g_part
    for (genvar b = 0; b < N_BARRIERS; b++) begin : g_barrier
      logic [N_TILES-1:0] arrive_bit;

      assign arrive_bit = (arrive_i && part_i == PART_W'(p) && index_i == IDX_W'(b))
                          ? N_TILES'(1) << tile_i : '0;
      assign arrived_all[p][b] = (arrived[p][b] & members_i[p]) | arrive_bit;
      assign complete_o[p][b] = (arrived_all[p][b] == members_i[p]) && (arrived_all[p][b] != '0);
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_q <= '0;
    end else begin
      for (int unsigned p = 0; p < N_PART; p++) begin
        for (int unsigned b = 0; b < N_BARRIERS; b++) begin
          if (complete_o[p][b]) begin
            gen_q[p][b] <= gen_q[p][b] + 1'b1;
          end
        end
      end
    end
  end

  assign gen_o = gen_q[part_i[SEL_W-1:0]][index_i];

endmodule
