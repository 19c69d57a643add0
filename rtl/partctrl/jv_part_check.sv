// ============================================================================
// jv_part_check.sv : Shadow partition table validation
// ============================================================================

module jv_part_check
  import jv_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned N_PART  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  start_i,
    input part_cfg_t  [ N_PART-1:0]              shadow_part_i,
    input logic       [ N_PART-1:0][N_TILES-1:0] shadow_members_i,
    input logic       [N_TILES-1:0][        1:0] shadow_pwr_i,
    input logic       [N_TILES-1:0]              shadow_reset_i,
    input pwr_state_e [N_TILES-1:0]              active_pwr_i,

    output logic                             done_o,
    output logic                             ok_o,
    // Banks of each valid partition, held until the next start
    output logic [N_PART-1:0][MAX_NODES-1:0] bank_set_o
);

  localparam int unsigned BANK_LOG2 = $clog2(N_TILES);
  localparam int unsigned COUNT_W = $clog2(MAX_NODES + 1);
  localparam int unsigned DRAM_MIN = 6;

  // ==========================================================================
  // Stage 1: per partition
  // ==========================================================================
  logic [ N_PART-1:0][MAX_NODES-1:0] bank_set;
  logic [ N_PART-1:0]                part_err;
  logic [N_TILES-1:0]                tile_err;

  for (genvar p = 0; p < N_PART; p++) begin : g_part
    logic      [MAX_NODES-1:0] used;
    logic      [MAX_NODES-1:0] set;
    logic      [  COUNT_W-1:0] count;
    logic      [  COUNT_W-1:0] expected;
    logic                      range_err;
    logic                      log2_err;
    logic                      dram_err;
    logic      [  DRAM_AW-1:0] dram_mask;
    // The part field is not checked, it always equals the index
    /* verilator lint_off UNUSEDSIGNAL */
    part_cfg_t                 entry;
    /* verilator lint_on UNUSEDSIGNAL */

    assign entry = shadow_part_i[p];

    always_comb begin
      used      = '0;
      set       = '0;
      range_err = 1'b0;
      for (int unsigned i = 0; i < MAX_NODES; i++) begin
        used[i] = (i < (32'd1 << entry.bank_log2));
      end
      for (int unsigned i = 0; i < MAX_NODES; i++) begin
        if (used[i]) begin
          set[entry.bank_list[i]] = 1'b1;
          if (32'(entry.bank_list[i]) >= N_TILES) begin
            range_err = 1'b1;
          end
        end
      end
    end

    always_comb begin
      count = '0;
      for (int unsigned b = 0; b < MAX_NODES; b++) begin
        count = count + COUNT_W'(set[b]);
      end
    end

    assign expected = (32'(entry.bank_log2) <= BANK_LOG2) ? COUNT_W'(1 << entry.bank_log2) : '0;
    assign log2_err = 32'(entry.bank_log2) > BANK_LOG2;
    assign dram_mask = (DRAM_AW'(1) << entry.dram_log2) - DRAM_AW'(1);
    assign dram_err  = entry.dram_en
                       && (32'(entry.dram_log2) < DRAM_MIN || (entry.dram_base & dram_mask) != '0);

    // Duplicate banks show up as fewer distinct banks than list entries
    always_comb begin
      if (entry.valid) begin
        part_err[p] = range_err || log2_err || dram_err || (count != expected);
        bank_set[p] = set;
      end else begin
        part_err[p] = shadow_members_i[p] != '0;
        bank_set[p] = '0;
      end
    end
  end

  // Tile power and reset requests
  for (genvar t = 0; t < N_TILES; t++) begin : g_tile
    assign tile_err[t] = (shadow_pwr_i[t] == 2'd3)
                         || (shadow_reset_i[t]
                             && (active_pwr_i[t] != PWR_ON || shadow_pwr_i[t] != 2'(PWR_ON)));
  end

  logic [N_PART-1:0][MAX_NODES-1:0] bank_set_q;
  logic [N_PART-1:0][  N_TILES-1:0] members_q;
  logic                             local_err_q;
  logic                             stage1_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bank_set_q  <= '0;
      members_q   <= '0;
      local_err_q <= 1'b0;
      stage1_q    <= 1'b0;
    end else begin
      stage1_q <= start_i;
      if (start_i) begin
        bank_set_q  <= bank_set;
        members_q   <= shadow_members_i;
        local_err_q <= (part_err != '0) || (tile_err != '0);
      end
    end
  end

  // ==========================================================================
  // Stage 2: across partitions
  // ==========================================================================
  logic overlap_err;

  always_comb begin
    logic [MAX_NODES-1:0] banks_seen;
    logic [  N_TILES-1:0] tiles_seen;
    overlap_err = 1'b0;
    banks_seen  = '0;
    tiles_seen  = '0;
    for (int unsigned p = 0; p < N_PART; p++) begin
      if ((banks_seen & bank_set_q[p]) != '0 || (tiles_seen & members_q[p]) != '0) begin
        overlap_err = 1'b1;
      end
      banks_seen = banks_seen | bank_set_q[p];
      tiles_seen = tiles_seen | members_q[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      ok_o   <= 1'b0;
    end else begin
      done_o <= stage1_q;
      ok_o   <= stage1_q && !local_err_q && !overlap_err;
    end
  end

  assign bank_set_o = bank_set_q;

endmodule
