// ============================================================================
// jv_part_ack.sv : Acknowledge collection and next-epoch search
// ============================================================================

module jv_part_ack
  import jv_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Registered acknowledges of every receiver
    input epoch_t [N_TILES-1:0] tile_ack_i,
    input epoch_t [N_TILES-1:0] bank_ack_i,
    input epoch_t               sys_ack_i,
    input epoch_t               sync_ack_i,

    // Receivers awaited for the pending or current epoch
    input logic [N_TILES-1:0] tile_wait_i,
    input logic [N_TILES-1:0] bank_wait_i,

    input  epoch_t epoch_i,
    output logic   acked_o,

    input  logic   search_start_i,
    output logic   search_done_o,
    output epoch_t next_epoch_o
);

  // ==========================================================================
  // Acknowledge check
  // ==========================================================================
  always_comb begin
    acked_o = (sys_ack_i == epoch_i) && (sync_ack_i == epoch_i);
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (tile_wait_i[t] && tile_ack_i[t] != epoch_i) begin
        acked_o = 1'b0;
      end
      if (bank_wait_i[t] && bank_ack_i[t] != epoch_i) begin
        acked_o = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Next epoch search
  // ==========================================================================
  // One candidate per cycle. A value still reported by an awaited receiver
  // is skipped, because that receiver would acknowledge it at once without
  // taking the new configuration.
  epoch_t candidate_q;
  logic   searching_q;
  logic   found_q;
  logic   taken;

  always_comb begin
    taken = (candidate_q == '0) || (sys_ack_i == candidate_q) || (sync_ack_i == candidate_q);
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (tile_wait_i[t] && tile_ack_i[t] == candidate_q) begin
        taken = 1'b1;
      end
      if (bank_wait_i[t] && bank_ack_i[t] == candidate_q) begin
        taken = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      searching_q <= 1'b0;
      found_q     <= 1'b0;
    end else begin
      if (search_start_i) begin
        candidate_q <= epoch_i + 1'b1;
        searching_q <= 1'b1;
        found_q     <= 1'b0;
      end else if (searching_q) begin
        if (taken) begin
          candidate_q <= candidate_q + 1'b1;
        end else begin
          searching_q <= 1'b0;
          found_q     <= 1'b1;
        end
      end
    end
  end

  assign search_done_o = found_q;
  assign next_epoch_o  = candidate_q;

endmodule
