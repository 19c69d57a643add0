// ============================================================================
// jv_part_ctrl_formal.sv : Partition controller proof harness
// ============================================================================

module jv_part_ctrl_formal
  import jv_pkg::*;
#(
    // Receivers answer promptly and the progress bound is checked
    parameter bit          FAIR         = 1'b0,
    parameter int unsigned PROGRESS_MAX = 42
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus, constrained below
    input logic                        req_valid,
    input logic [4:0]                  req_pick,
    input logic [REG_DW-1:0]           req_wdata,
    input logic [REG_DW/8-1:0]         req_wstrb,
    input epoch_t [3:0]                free_tile_ack,
    input logic   [3:0]                free_quiesced,
    input logic   [3:0]                free_stopped,
    input epoch_t [3:0]                free_bank_ack,
    input epoch_t                      free_sys_ack,
    input epoch_t                      free_sync_ack,
    input logic   [3:0]                free_dma_idle,
    input logic   [3:0][PART_W-1:0]    free_dma_part,
    input logic   [3:0]                free_pwr_ack
);

  localparam int unsigned N_TILES    = 4;
  localparam int unsigned N_PART     = 2;
  localparam int unsigned N_DMA      = 4;
  localparam int unsigned QUIESCE_RT = 6;

  // Sequencer states, as encoded in jv_part_seq
  localparam logic [4:0] STATE_BOOT    = 5'd0;
  localparam logic [4:0] STATE_IDLE    = 5'd1;
  localparam logic [4:0] STATE_ABORT   = 5'd8;
  localparam logic [4:0] STATE_RELEASE = 5'd11;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // ==========================================================================
  // Controller
  // ==========================================================================
  jv_tile_ctrl_if tile_ctrl[N_TILES] ();
  jv_bank_ctrl_if bank_ctrl[N_TILES] ();
  jv_sys_ctrl_if  sys_ctrl ();
  jv_sync_ctrl_if sync_ctrl ();
  jv_reg_if       reg_bus ();

  logic [N_TILES-1:0] pwr_req;
  logic [N_TILES-1:0] pwr_ack;
  logic [1:0]         irq;

  jv_part_ctrl #(
      .MESH_COLS   (2),
      .MESH_ROWS   (2),
      .PART_LIMIT  (N_PART),
      .RESET_CYCLES(2)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_ctrl     (tile_ctrl),
      .bank_ctrl     (bank_ctrl),
      .sys_ctrl      (sys_ctrl),
      .sync_ctrl     (sync_ctrl),
      .reg_bus       (reg_bus),
      .tile_pwr_req_o(pwr_req),
      .tile_pwr_ack_i(pwr_ack),
      .irq_o         (irq)
  );

  // ==========================================================================
  // Register writes
  // ==========================================================================
  // Only writes that change state are offered: the first three registers of
  // both partition blocks, every TILE_CFG, COMMIT, ABORT and both timeouts.
  logic [REG_AW-1:0] req_addr;

  always_comb begin
    unique case (req_pick)
      5'd0:    req_addr = REG_PART_BASE + 16'h00;
      5'd1:    req_addr = REG_PART_BASE + 16'h04;
      5'd2:    req_addr = REG_PART_BASE + 16'h08;
      5'd3:    req_addr = REG_PART_BASE + 16'h40;
      5'd4:    req_addr = REG_PART_BASE + 16'h44;
      5'd5:    req_addr = REG_PART_BASE + 16'h48;
      5'd6:    req_addr = REG_TILE_CFG + 16'h0;
      5'd7:    req_addr = REG_TILE_CFG + 16'h4;
      5'd8:    req_addr = REG_TILE_CFG + 16'h8;
      5'd9:    req_addr = REG_TILE_CFG + 16'hC;
      5'd10:   req_addr = REG_COMMIT;
      5'd11:   req_addr = REG_ABORT;
      5'd12:   req_addr = REG_DRAIN_TIMEOUT;
      default: req_addr = REG_PWR_TIMEOUT;
    endcase
  end

  assign reg_bus.req_valid = req_valid;
  assign reg_bus.req_write = 1'b1;
  assign reg_bus.req_addr  = req_addr;
  assign reg_bus.req_wdata = req_wdata;
  assign reg_bus.req_wstrb = req_wstrb;

  // ==========================================================================
  // Receivers
  // ==========================================================================
  // Free in the safety task. In the progress task every receiver returns the
  // epoch it is sent one cycle later, a tile reports quiesced two cycles
  // after quiesce, DMA is idle and the power switch answers in one cycle.
  epoch_t [N_TILES-1:0] fair_tile_ack_q;
  logic   [N_TILES-1:0] fair_quiesced_q;
  logic   [N_TILES-1:0] fair_quiesce_q;
  epoch_t [N_TILES-1:0] fair_bank_ack_q;
  epoch_t               fair_sys_ack_q;
  epoch_t               fair_sync_ack_q;
  logic   [N_TILES-1:0] fair_pwr_ack_q;

  for (genvar t = 0; t < N_TILES; t++) begin : g_rx
    always_ff @(posedge clk_i) begin
      if (!rst_ni || tile_ctrl[t].rst) begin
        fair_tile_ack_q[t] <= '0;
        fair_quiesced_q[t] <= 1'b0;
        fair_quiesce_q[t]  <= 1'b0;
      end else if (tile_ctrl[t].clk_en) begin
        fair_tile_ack_q[t] <= tile_ctrl[t].cfg.epoch;
        fair_quiesce_q[t]  <= tile_ctrl[t].quiesce;
        fair_quiesced_q[t] <= tile_ctrl[t].quiesce && fair_quiesce_q[t];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fair_bank_ack_q[t] <= '0;
        fair_pwr_ack_q[t]  <= 1'b0;
      end else begin
        fair_bank_ack_q[t] <= bank_ctrl[t].cfg.epoch;
        fair_pwr_ack_q[t]  <= pwr_req[t];
      end
    end

    assign tile_ctrl[t].ack_epoch = tile_ctrl[t].iso ? '0
                                  : (FAIR ? fair_tile_ack_q[t] : free_tile_ack[t]);
    assign tile_ctrl[t].quiesced  = !tile_ctrl[t].iso
                                    && (FAIR ? fair_quiesced_q[t] : free_quiesced[t]);
    assign tile_ctrl[t].stopped   = !tile_ctrl[t].iso && free_stopped[t];
    assign bank_ctrl[t].ack_epoch = FAIR ? fair_bank_ack_q[t] : free_bank_ack[t];
    assign pwr_ack[t]             = FAIR ? fair_pwr_ack_q[t] : free_pwr_ack[t];
  end

  // A power acknowledge high at array reset holds the tile in reset. The
  // proofs leave that case out and start with every acknowledge low. The unit
  // test partctrl_pwr_ack_reset exercises it in simulation.
  always_comb begin
    assume (rst_ni || pwr_ack == '0);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fair_sys_ack_q  <= '0;
      fair_sync_ack_q <= '0;
    end else begin
      fair_sys_ack_q  <= sys_ctrl.epoch;
      fair_sync_ack_q <= sync_ctrl.epoch;
    end
  end

  assign sys_ctrl.ack_epoch  = FAIR ? fair_sys_ack_q : free_sys_ack;
  assign sync_ctrl.ack_epoch = FAIR ? fair_sync_ack_q : free_sync_ack;
  assign sys_ctrl.dma_idle   = FAIR ? '1 : free_dma_idle;
  assign sys_ctrl.dma_part   = free_dma_part;

  // ==========================================================================
  // Trackers
  // ==========================================================================
  logic [N_TILES-1:0] quiesce;
  logic [N_TILES-1:0] clk_en;
  logic [N_TILES-1:0] iso;
  logic [N_TILES-1:0] tile_rst;

  for (genvar t = 0; t < N_TILES; t++) begin : g_probe
    assign quiesce[t]  = tile_ctrl[t].quiesce;
    assign clk_en[t]   = tile_ctrl[t].clk_en;
    assign iso[t]      = tile_ctrl[t].iso;
    assign tile_rst[t] = tile_ctrl[t].rst;
  end

  logic [N_TILES-1:0][2:0] quiesce_age_q;
  logic [N_DMA-1:0][2:0]   hold_age_q;
  logic                    drained;
  logic                    drained_q;
  logic                    drained_q2;
  epoch_t                  epoch_prev_q;
  logic [N_TILES-1:0]      quiesce_prev_q;
  logic [N_TILES-1:0]      affected_prev_q;
  logic [N_TILES-1:0]      clk_en_prev_q;
  logic [N_TILES-1:0]      iso_prev_q;
  logic [N_TILES-1:0]      rst_prev_q;
  tile_cfg_t [N_TILES-1:0] cfg_prev_q;
  tile_cfg_t [N_TILES-1:0] cfg_now;
  logic                    aborted_q;
  epoch_t                  start_epoch_q;
  part_cfg_t [N_PART-1:0]  start_part_q;
  logic [7:0]              busy_count_q;
  // Trackers hold a previous cycle once one cycle has passed after reset
  logic                    armed_q;

  for (genvar t = 0; t < N_TILES; t++) begin : g_cfg
    assign cfg_now[t] = tile_ctrl[t].cfg;
  end

  always_comb begin
    drained = 1'b1;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (u_ctrl.u_seq.stop_q[t] && !(quiesce[t] && u_ctrl.tile_quiesced_q[t]
                                      && quiesce_age_q[t] >= 3'(QUIESCE_RT))) begin
        drained = 1'b0;
      end
    end
    for (int unsigned c = 0; c < N_DMA; c++) begin
      if (u_ctrl.u_seq.dma_affected_q[c] && !(sys_ctrl.dma_hold[c] && u_ctrl.dma_idle_q[c]
                                              && hold_age_q[c] >= 3'(QUIESCE_RT))) begin
        drained = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiesce_age_q   <= '0;
      hold_age_q      <= '0;
      drained_q       <= 1'b0;
      drained_q2      <= 1'b0;
      epoch_prev_q    <= '0;
      quiesce_prev_q  <= '0;
      affected_prev_q <= '0;
      clk_en_prev_q   <= '1;
      iso_prev_q      <= '0;
      rst_prev_q      <= '0;
      cfg_prev_q      <= cfg_now;
      aborted_q       <= 1'b0;
      busy_count_q    <= '0;
      armed_q         <= 1'b0;
    end else begin
      armed_q         <= 1'b1;
      for (int unsigned t = 0; t < N_TILES; t++) begin
        if (!quiesce[t]) quiesce_age_q[t] <= '0;
        else if (quiesce_age_q[t] != '1) quiesce_age_q[t] <= quiesce_age_q[t] + 1'b1;
      end
      for (int unsigned c = 0; c < N_DMA; c++) begin
        if (!sys_ctrl.dma_hold[c]) hold_age_q[c] <= '0;
        else if (hold_age_q[c] != '1) hold_age_q[c] <= hold_age_q[c] + 1'b1;
      end
      drained_q       <= drained;
      drained_q2      <= drained_q;
      epoch_prev_q    <= sys_ctrl.epoch;
      quiesce_prev_q  <= quiesce;
      affected_prev_q <= u_ctrl.affected;
      clk_en_prev_q   <= clk_en;
      iso_prev_q      <= iso;
      rst_prev_q      <= tile_rst;
      cfg_prev_q      <= cfg_now;
      aborted_q       <= (u_ctrl.u_seq.state_q == STATE_ABORT);
      busy_count_q    <= (u_ctrl.busy && busy_count_q != '1) ? busy_count_q + 1'b1
                       : (u_ctrl.busy ? busy_count_q : '0);
    end
  end

  // Table and epoch at the start of the running sequence
  always_ff @(posedge clk_i) begin
    if (!rst_ni || u_ctrl.u_seq.state_q inside {STATE_BOOT, STATE_IDLE}) begin
      start_epoch_q <= sys_ctrl.epoch;
      start_part_q  <= u_ctrl.active_part;
    end
  end

  // Every receiver awaited by the running switch has acknowledged
  logic all_acked;
  logic all_acked_q;

  always_ff @(posedge clk_i) begin
    all_acked_q <= all_acked;
  end

  always_comb begin
    all_acked = (u_ctrl.sys_ack_q == sys_ctrl.epoch) && (u_ctrl.sync_ack_q == sys_ctrl.epoch);
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (u_ctrl.u_seq.await_tile_q[t]
          && (u_ctrl.tile_ack_q[t] != sys_ctrl.epoch || tile_rst[t])) begin
        all_acked = 1'b0;
      end
      if (u_ctrl.u_seq.bank_change_q[t] && u_ctrl.bank_ack_q[t] != sys_ctrl.epoch) begin
        all_acked = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk_i) begin
    if (rst_ni && armed_q) begin
      // No switch before every affected tile and channel has drained. The
      // epoch moves two cycles after the drain check: one for the step
      // change, one for the register.
      a_switch_drained : assert (sys_ctrl.epoch == epoch_prev_q || drained_q2);

      // No release before every acknowledge of the new epoch, as seen in
      // the cycle that decides the release
      a_release_acked :
      assert (u_ctrl.u_seq.state_q != STATE_RELEASE || all_acked_q);

      // An abort leaves the old table and epoch and clears marks and holds
      a_abort_old_table :
      assert (!aborted_q || (sys_ctrl.epoch == start_epoch_q
                             && u_ctrl.active_part == start_part_q
                             && u_ctrl.draining_q == '0 && sys_ctrl.dma_hold == '0));

      a_reject_old_table :
      assert (!irq[1] || !(u_ctrl.result inside {PRES_INVALID, PRES_DRAIN_TIMEOUT,
                                                  PRES_PWR_TIMEOUT, PRES_ABORTED})
              || (sys_ctrl.epoch == start_epoch_q && u_ctrl.active_part == start_part_q));

      // Progress under the fair environment
      if (FAIR) begin
        a_progress : assert (busy_count_q < 8'(PROGRESS_MAX));
      end
    end
  end

  // Unaffected tiles never see quiesce or any other change
  for (genvar t = 0; t < N_TILES; t++) begin : g_tile_prop
    always @(posedge clk_i) begin
      if (rst_ni && armed_q) begin
        a_unaffected_no_quiesce : assert (quiesce_prev_q[t] || !quiesce[t] || u_ctrl.affected[t]);
        a_unaffected_stable :
        assert (u_ctrl.affected[t] || affected_prev_q[t]
                || (clk_en[t] == clk_en_prev_q[t] && iso[t] == iso_prev_q[t]
                    && tile_rst[t] == rst_prev_q[t] && cfg_now[t] == cfg_prev_q[t]));
      end
    end
  end

endmodule
