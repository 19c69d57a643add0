// ============================================================================
// jv_ref_ctrl_mon.sv : Partition controller outputs compared with the model
// ============================================================================

module jv_ref_ctrl_mon
  import jv_pkg::*;
  import jv_ref_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input logic               clk_i,
    input logic               rst_ni,
    jv_tile_ctrl_if.ctrl      tile_ctrl     [N_TILES],
    jv_bank_ctrl_if.ctrl      bank_ctrl     [N_TILES],
    jv_sync_ctrl_if.ctrl      sync_ctrl,
    jv_sys_ctrl_if.ctrl       sys_ctrl,
    input logic [N_TILES-1:0] tile_pwr_ack_i,
    input logic [        1:0] irq_o
);

  // A receiver takes a table that settles one cycle after its epoch, so a
  // new value is compared two cycles after it first appears
  localparam int unsigned SETTLE = 2;

  // Reset values are compared once the acknowledge settle time has passed
  localparam int unsigned RESET_SETTLE = 4;

  jv_ref_model model;

  tile_cfg_t   tile_cfg  [N_TILES];
  bank_cfg_t   bank_cfg  [N_TILES];
  logic        quiesce   [N_TILES];
  logic        clk_en    [N_TILES];
  logic        iso       [N_TILES];
  logic        tile_rst  [N_TILES];
  logic        draining  [N_TILES];

  tile_cfg_t   tile_cfg_q[N_TILES];
  bank_cfg_t   bank_cfg_q[N_TILES];
  logic        quiesce_q [N_TILES];
  logic        clk_en_q  [N_TILES];
  logic        iso_q     [N_TILES];
  logic        tile_rst_q[N_TILES];
  logic        draining_q[N_TILES];
  int unsigned tile_wait [N_TILES];
  int unsigned bank_wait [N_TILES];
  epoch_t      sync_epoch_q;
  epoch_t      sys_epoch_q;
  int unsigned sync_wait;
  int unsigned sys_wait;
  int unsigned settle;
  logic        held      [N_TILES];

  initial begin
    model = jv_ref_model::get();
  end

  for (genvar t = 0; t < N_TILES; t++) begin : g_tile
    assign tile_cfg[t] = tile_ctrl[t].cfg;
    assign bank_cfg[t] = bank_ctrl[t].cfg;
    assign quiesce[t]  = tile_ctrl[t].quiesce;
    assign clk_en[t]   = tile_ctrl[t].clk_en;
    assign iso[t]      = tile_ctrl[t].iso;
    assign tile_rst[t] = tile_ctrl[t].rst;
    assign draining[t] = sync_ctrl.draining[t];
  end

  // ==========================================================================
  // Reset values
  // ==========================================================================
  function automatic void check_reset_state();
    part_cfg_t want;
    want = model.reset_cfg();
    for (int t = 0; t < N_TILES; t++) begin
      if (!model.cfg_equal(tile_cfg[t].part, want) || tile_cfg[t].epoch != '0) begin
        model.fail($sformatf("tile %0d configuration after reset is not the reset table", t));
      end
      if (!bank_cfg[t].owned || bank_cfg[t].owner != '0 || bank_cfg[t].epoch != '0) begin
        model.fail($sformatf("bank %0d owner after reset is not partition 0", t));
      end
      if (!sync_ctrl.tile_valid[t] || sync_ctrl.tile_part[t] != '0 || draining[t]) begin
        model.fail($sformatf("sync unit membership of tile %0d after reset", t));
      end
      // A tile whose power switch still acknowledges stays in reset until
      // the acknowledge falls
      held[t] = tile_pwr_ack_i[t];
      if (!held[t] && (quiesce[t] || !clk_en[t] || iso[t] || tile_rst[t])) begin
        model.fail($sformatf("tile %0d quiesce %0b clock %0b isolation %0b reset %0b after reset",
                             t, quiesce[t], clk_en[t], iso[t], tile_rst[t]));
      end
    end
    if (!model.cfg_equal(sys_ctrl.part[0], want) || sys_ctrl.epoch != '0
        || sync_ctrl.epoch != '0) begin
      model.fail("system port or sync unit configuration after reset");
    end
    for (int p = 1; p < MAX_PARTITIONS; p++) begin
      if (sys_ctrl.part[p].valid) model.fail($sformatf("partition %0d valid after reset", p));
    end
  endfunction

  // ==========================================================================
  // Changes, in the order the commit sequence makes them
  // ==========================================================================
  always @(posedge clk_i) begin
    model.now_cycle++;
    if (!rst_ni) begin
      settle = RESET_SETTLE;
      for (int t = 0; t < N_TILES; t++) begin
        tile_wait[t] = 0;
        bank_wait[t] = 0;
      end
      sync_wait = 0;
      sys_wait  = 0;
    end else if (settle > 0) begin
      settle--;
      if (settle == 0) check_reset_state();
    end else begin
      if (irq_o != '0) model.ctrl_irq(irq_o);

      if (sys_ctrl.epoch != sys_epoch_q) begin
        model.ctrl_epoch(sys_ctrl.epoch);
        sys_wait = SETTLE;
      end else if (sys_wait > 0 && --sys_wait == 0) begin
        for (int p = 0; p < n_partitions(N_TILES); p++) begin
          model.ctrl_sys_cfg(p, sys_ctrl.part[p], sys_ctrl.epoch);
        end
      end

      if (sync_ctrl.epoch != sync_epoch_q) begin
        sync_wait = SETTLE;
      end else if (sync_wait > 0 && --sync_wait == 0) begin
        model.ctrl_sync_cfg(MAX_NODES'(sync_ctrl.tile_valid), sync_ctrl.tile_part,
                            sync_ctrl.epoch);
      end

      for (int t = 0; t < N_TILES; t++) begin
        if (draining[t] != draining_q[t]) model.ctrl_draining(t, draining[t]);
        if (quiesce[t] != quiesce_q[t]) model.ctrl_tile_event(t, "quiesce", quiesce[t]);
        if (iso[t] != iso_q[t] && !held[t]) model.ctrl_tile_event(t, "isolation", iso[t]);
        if (held[t]) begin
          held[t] = tile_rst[t] || iso[t] || !clk_en[t];
        end else begin
          if (clk_en[t] != clk_en_q[t]) model.ctrl_clock(t, clk_en[t]);
          if (tile_rst[t] && !tile_rst_q[t]) model.ctrl_tile_reset(t);
          if (!tile_rst[t] && tile_rst_q[t]) model.ctrl_tile_event(t, "reset", 1'b0);
        end

        if (tile_cfg[t] != tile_cfg_q[t]) begin
          tile_wait[t] = SETTLE;
        end else if (tile_wait[t] > 0 && --tile_wait[t] == 0) begin
          model.ctrl_tile_cfg(t, tile_cfg[t]);
        end
        if (bank_cfg[t] != bank_cfg_q[t]) begin
          bank_wait[t] = SETTLE;
        end else if (bank_wait[t] > 0 && --bank_wait[t] == 0) begin
          model.ctrl_bank_cfg(t, bank_cfg[t]);
        end
      end
    end

    for (int t = 0; t < N_TILES; t++) begin
      tile_cfg_q[t] = tile_cfg[t];
      bank_cfg_q[t] = bank_cfg[t];
      quiesce_q[t]  = quiesce[t];
      clk_en_q[t]   = clk_en[t];
      iso_q[t]      = iso[t];
      tile_rst_q[t] = tile_rst[t];
      draining_q[t] = draining[t];
    end
    sync_epoch_q = sync_ctrl.epoch;
    sys_epoch_q  = sys_ctrl.epoch;
  end

endmodule

bind jv_part_ctrl jv_ref_ctrl_mon #(
    .N_TILES(N_TILES)
) u_ref_ctrl_mon (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tile_ctrl     (tile_ctrl),
    .bank_ctrl     (bank_ctrl),
    .sync_ctrl     (sync_ctrl),
    .sys_ctrl      (sys_ctrl),
    .tile_pwr_ack_i(tile_pwr_ack_i),
    .irq_o         (irq_o)
);
