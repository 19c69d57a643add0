// ============================================================================
// jv_part_ctrl.sv : Partition controller top
// ============================================================================

module jv_part_ctrl
  import jv_pkg::*;
#(
    parameter  int unsigned MESH_COLS    = 4,
    parameter  int unsigned MESH_ROWS    = 4,
    // Proof harnesses shrink these; the array keeps the defaults
    parameter  int unsigned PART_LIMIT   = MAX_PARTITIONS,
    parameter  int unsigned RESET_CYCLES = 16,
    localparam int unsigned N_TILES      = MESH_COLS * MESH_ROWS
) (
    input logic clk_i,
    input logic rst_ni,

    jv_tile_ctrl_if.ctrl tile_ctrl[N_TILES],
    jv_bank_ctrl_if.ctrl bank_ctrl[N_TILES],
    jv_sys_ctrl_if.ctrl  sys_ctrl,
    jv_sync_ctrl_if.ctrl sync_ctrl,
    jv_reg_if.sub        reg_bus,

    output logic [N_TILES-1:0] tile_pwr_req_o,
    input  logic [N_TILES-1:0] tile_pwr_ack_i,
    output logic [        1:0] irq_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int unsigned N_PART = (n_partitions(
      N_TILES
  ) < PART_LIMIT) ? n_partitions(
      N_TILES
  ) : PART_LIMIT;
  localparam int unsigned N_DMA = 4;

  // ==========================================================================
  // Input registers
  // ==========================================================================
  epoch_t [N_TILES-1:0]             tile_ack_q;
  epoch_t [N_TILES-1:0]             bank_ack_q;
  epoch_t                           sys_ack_q;
  epoch_t                           sync_ack_q;
  logic   [N_TILES-1:0]             tile_quiesced_q;
  logic   [N_TILES-1:0]             tile_stopped_q;
  logic   [N_TILES-1:0]             pwr_ack_q;
  logic   [  N_DMA-1:0]             dma_idle_q;
  logic   [  N_DMA-1:0][PART_W-1:0] dma_part_q;

  for (genvar t = 0; t < N_TILES; t++) begin : g_tile_in
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        tile_ack_q[t]      <= '0;
        bank_ack_q[t]      <= '0;
        tile_quiesced_q[t] <= 1'b0;
        tile_stopped_q[t]  <= 1'b0;
      end else begin
        tile_ack_q[t]      <= tile_ctrl[t].ack_epoch;
        bank_ack_q[t]      <= bank_ctrl[t].ack_epoch;
        tile_quiesced_q[t] <= tile_ctrl[t].quiesced;
        tile_stopped_q[t]  <= tile_ctrl[t].stopped;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sys_ack_q  <= '0;
      sync_ack_q <= '0;
      pwr_ack_q  <= '0;
      dma_idle_q <= '0;
      dma_part_q <= '0;
    end else begin
      sys_ack_q  <= sys_ctrl.ack_epoch;
      sync_ack_q <= sync_ctrl.ack_epoch;
      pwr_ack_q  <= tile_pwr_ack_i;
      dma_idle_q <= sys_ctrl.dma_idle;
      dma_part_q <= sys_ctrl.dma_part;
    end
  end

  // ==========================================================================
  // Power acknowledge at array reset
  // ==========================================================================
  // A tile whose switch still acknowledges a power-down when the array leaves
  // reset is held in reset until the acknowledge falls. The sample flop has no
  // reset so that it holds the acknowledge seen during reset in the first
  // cycle after it.
  logic [N_TILES-1:0] pwr_ack_sample_q;
  logic [N_TILES-1:0] ack_hold_q;
  logic [N_TILES-1:0] ack_hold;
  logic [N_TILES-1:0] tile_rst;
  logic [N_TILES-1:0] tile_iso;

  always_ff @(posedge clk_i) begin
    pwr_ack_sample_q <= tile_pwr_ack_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_hold_q <= '1;
    end else begin
      ack_hold_q <= ack_hold_q & pwr_ack_sample_q;
    end
  end

  assign ack_hold = ack_hold_q & pwr_ack_sample_q;

  // ==========================================================================
  // Registers
  // ==========================================================================
  part_cfg_t    [ N_PART-1:0]              shadow_part;
  logic         [ N_PART-1:0][N_TILES-1:0] shadow_members;
  logic         [N_TILES-1:0][        1:0] shadow_pwr;
  logic         [N_TILES-1:0]              shadow_action;
  logic         [N_TILES-1:0]              shadow_reset;
  logic         [       15:0]              drain_timeout;
  logic         [       15:0]              pwr_timeout;
  logic                                    commit;
  logic                                    abort;
  logic                                    busy;
  logic                                    cfg_wait_q;
  part_result_e                            result;
  epoch_t                                  epoch_q;
  logic                                    reset_clear;
  part_cfg_t    [ N_PART-1:0]              active_part;
  logic         [ N_PART-1:0][N_TILES-1:0] active_members;
  pwr_state_e   [N_TILES-1:0]              active_pwr;
  logic         [N_TILES-1:0]              active_action;
  logic         [N_TILES-1:0]              halt_set;
  logic         [N_TILES-1:0]              restart;
  logic         [N_TILES-1:0]              halt;
  logic         [N_TILES-1:0]              start;
  logic         [N_TILES-1:0][   XLEN-1:0] start_pc;

  tile_cfg_t    [N_TILES-1:0]              tile_cfg_q;
  bank_cfg_t    [N_TILES-1:0]              bank_cfg_q;
  logic         [N_TILES-1:0]              tile_quiesce_q;
  logic         [N_TILES-1:0]              tile_clk_en_q;
  logic         [N_TILES-1:0]              tile_iso_q;
  logic         [N_TILES-1:0]              tile_rst_q;
  logic         [N_TILES-1:0]              tile_pwr_req_q;
  logic         [N_TILES-1:0]              sync_valid_q;
  logic         [N_TILES-1:0][ PART_W-1:0] sync_part_q;
  logic         [N_TILES-1:0]              draining_q;
  logic         [  N_DMA-1:0]              dma_hold_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [N_TILES-1:0]              affected;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_part_regs #(
      .N_TILES(N_TILES),
      .N_PART (N_PART)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_bus         (reg_bus),
      .shadow_part_o   (shadow_part),
      .shadow_members_o(shadow_members),
      .shadow_pwr_o    (shadow_pwr),
      .shadow_action_o (shadow_action),
      .shadow_reset_o  (shadow_reset),
      .drain_timeout_o (drain_timeout),
      .pwr_timeout_o   (pwr_timeout),
      .commit_o        (commit),
      .abort_o         (abort),
      .busy_i          (busy),
      .ack_wait_i      (cfg_wait_q),
      .result_i        (result),
      .epoch_i         (epoch_q),
      .reset_clear_i   (reset_clear),
      .active_part_i   (active_part),
      .active_members_i(active_members),
      .active_pwr_i    (active_pwr),
      .active_action_i (active_action),
      .tile_stopped_i  (tile_stopped_q),
      .tile_quiesced_i (tile_quiesced_q),
      .tile_quiesce_i  (tile_quiesce_q),
      .tile_rst_i      (tile_rst),
      .halt_set_i      (halt_set),
      .restart_i       (restart),
      .halt_o          (halt),
      .start_o         (start),
      .start_pc_o      (start_pc)
  );

  // ==========================================================================
  // Validation
  // ==========================================================================
  logic                             check_start;
  logic                             check_done;
  logic                             check_ok;
  logic [N_PART-1:0][MAX_NODES-1:0] bank_set;

  jv_part_check #(
      .N_TILES(N_TILES),
      .N_PART (N_PART)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (check_start),
      .shadow_part_i   (shadow_part),
      .shadow_members_i(shadow_members),
      .shadow_pwr_i    (shadow_pwr),
      .shadow_reset_i  (shadow_reset),
      .active_pwr_i    (active_pwr),
      .done_o          (check_done),
      .ok_o            (check_ok),
      .bank_set_o      (bank_set)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  jv_part_seq #(
      .N_TILES     (N_TILES),
      .N_PART      (N_PART),
      .N_DMA       (N_DMA),
      .RESET_CYCLES(RESET_CYCLES)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_i        (commit),
      .abort_i         (abort),
      .shadow_part_i   (shadow_part),
      .shadow_members_i(shadow_members),
      .shadow_pwr_i    (shadow_pwr),
      .shadow_action_i (shadow_action),
      .shadow_reset_i  (shadow_reset),
      .drain_timeout_i (drain_timeout),
      .pwr_timeout_i   (pwr_timeout),
      .busy_o          (busy),
      .ack_wait_o      (cfg_wait_q),
      .result_o        (result),
      .reset_clear_o   (reset_clear),
      .halt_set_o      (halt_set),
      .restart_o       (restart),
      .check_start_o   (check_start),
      .check_done_i    (check_done),
      .check_ok_i      (check_ok),
      .bank_set_i      (bank_set),
      .tile_ack_i      (tile_ack_q),
      .bank_ack_i      (bank_ack_q),
      .sys_ack_i       (sys_ack_q),
      .sync_ack_i      (sync_ack_q),
      .tile_quiesced_i (tile_quiesced_q),
      .dma_idle_i      (dma_idle_q),
      .dma_part_i      (dma_part_q),
      .pwr_ack_i       (pwr_ack_q),
      .rst_hold_i      (ack_hold),
      .active_part_o   (active_part),
      .active_members_o(active_members),
      .active_pwr_o    (active_pwr),
      .active_action_o (active_action),
      .epoch_o         (epoch_q),
      .tile_cfg_o      (tile_cfg_q),
      .quiesce_o       (tile_quiesce_q),
      .clk_en_o        (tile_clk_en_q),
      .iso_o           (tile_iso_q),
      .tile_rst_o      (tile_rst_q),
      .pwr_req_o       (tile_pwr_req_q),
      .bank_cfg_o      (bank_cfg_q),
      .sync_valid_o    (sync_valid_q),
      .sync_part_o     (sync_part_q),
      .draining_o      (draining_q),
      .dma_hold_o      (dma_hold_q),
      .affected_o      (affected),
      .irq_o           (irq_o)
  );

  // ==========================================================================
  // Sideband outputs
  // ==========================================================================
  // A tile held for its power acknowledge is isolated as a gated tile, and
  // both isolation and reset end in the cycle the acknowledge is seen low.
  assign tile_rst = tile_rst_q | ack_hold;
  assign tile_iso = tile_iso_q | ack_hold;

  for (genvar t = 0; t < N_TILES; t++) begin : g_tile_out
    assign tile_ctrl[t].cfg      = tile_cfg_q[t];
    assign tile_ctrl[t].quiesce  = tile_quiesce_q[t];
    assign tile_ctrl[t].halt     = halt[t];
    assign tile_ctrl[t].start    = start[t];
    assign tile_ctrl[t].start_pc = start_pc[t];
    assign tile_ctrl[t].clk_en   = tile_clk_en_q[t];
    assign tile_ctrl[t].iso      = tile_iso[t];
    assign tile_ctrl[t].rst      = tile_rst[t];
    assign bank_ctrl[t].cfg      = bank_cfg_q[t];
  end

  assign tile_pwr_req_o = tile_pwr_req_q;

  logic      [     MAX_NODES-1:0]             sync_valid_full;
  logic      [     MAX_NODES-1:0][PART_W-1:0] sync_part_full;
  logic      [     MAX_NODES-1:0]             draining_full;
  part_cfg_t [MAX_PARTITIONS-1:0]             sys_part_full;

  always_comb begin
    sync_valid_full = '0;
    sync_part_full  = '0;
    draining_full   = '0;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      sync_valid_full[t] = sync_valid_q[t];
      sync_part_full[t]  = sync_part_q[t];
      draining_full[t]   = draining_q[t];
    end
    sys_part_full = '0;
    for (int unsigned p = 0; p < N_PART; p++) begin
      sys_part_full[p] = active_part[p];
    end
  end

  assign sync_ctrl.tile_valid = sync_valid_full;
  assign sync_ctrl.tile_part  = sync_part_full;
  assign sync_ctrl.draining   = draining_full;
  assign sync_ctrl.epoch      = epoch_q;

  assign sys_ctrl.part        = sys_part_full;
  assign sys_ctrl.epoch       = epoch_q;
  assign sys_ctrl.dma_hold    = dma_hold_q;

endmodule
