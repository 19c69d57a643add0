// ============================================================================
// jv_part_ctrl.sv : Partition table, configuration delivery, tile control
// ============================================================================

module jv_part_ctrl
  import jv_pkg::*;
#(
    parameter  int unsigned MESH_COLS = 4,
    parameter  int unsigned MESH_ROWS = 4,
    localparam int unsigned N_TILES   = MESH_COLS * MESH_ROWS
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
  localparam int unsigned N_PART = n_partitions(N_TILES);
  localparam int unsigned BANK_LOG2 = $clog2(N_TILES);

  // Both ends of every sideband are registered, so an acknowledge read here
  // reflects the configuration driven ACK_SETTLE cycles earlier at the latest.
  localparam int unsigned ACK_SETTLE = 4;
  localparam int unsigned SETTLE_W = $clog2(ACK_SETTLE + 1);

  localparam int unsigned TILE_IDX_W = $clog2(N_TILES);
  localparam logic [REG_AW-1:0] TILE_END = REG_TILE_BASE + REG_AW'(N_TILES * TILE_REG_STRIDE);

  // ==========================================================================
  // Reset partition table
  // ==========================================================================
  function automatic part_cfg_t reset_entry(int unsigned p);
    part_cfg_t entry;
    entry = '0;
    if (p == 0) begin
      entry.valid     = 1'b1;
      entry.part      = '0;
      entry.bank_log2 = 3'(BANK_LOG2);
      for (int unsigned b = 0; b < N_TILES; b++) begin
        entry.bank_list[b] = BANK_W'(b);
      end
      entry.dram_en   = 1'b1;
      entry.dram_base = RESET_DRAM_BASE;
      entry.dram_log2 = RESET_DRAM_LOG2;
    end else begin
      entry.part = PART_W'(p);
    end
    return entry;
  endfunction

  // ==========================================================================
  // Active table
  // ==========================================================================
  part_cfg_t  [MAX_PARTITIONS-1:0]             part_q;
  logic       [       N_TILES-1:0]             member_q;
  logic       [       N_TILES-1:0][PART_W-1:0] tile_part_q;
  pwr_state_e [       N_TILES-1:0]             pwr_q;
  logic       [       N_TILES-1:0]             bank_owned_q;
  logic       [       N_TILES-1:0][PART_W-1:0] bank_owner_q;
  epoch_t                                      epoch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < MAX_PARTITIONS; p++) begin
        part_q[p] <= (p < N_PART) ? reset_entry(p) : '0;
      end
      member_q     <= '1;
      tile_part_q  <= '0;
      pwr_q        <= {N_TILES{PWR_ON}};
      bank_owned_q <= '1;
      bank_owner_q <= '0;
      epoch_q      <= '0;
    end
  end

  // ==========================================================================
  // Tile state kept by the controller
  // ==========================================================================
  // Nothing moves a tile in this release, so no tile is affected by a
  // sequence. The bound checker reads the mask.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_TILES-1:0] affected;
  /* verilator lint_on UNUSEDSIGNAL */
  assign affected = '0;

  logic [N_TILES-1:0] tile_clk_en_q;
  logic [N_TILES-1:0] tile_iso_q;
  logic [N_TILES-1:0] tile_rst_q;
  logic [N_TILES-1:0] tile_pwr_req_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tile_clk_en_q  <= '1;
      tile_iso_q     <= '0;
      tile_rst_q     <= '0;
      tile_pwr_req_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TILES; t++) begin
        tile_clk_en_q[t]  <= (pwr_q[t] == PWR_ON);
        tile_iso_q[t]     <= (pwr_q[t] == PWR_POWER);
        tile_pwr_req_q[t] <= (pwr_q[t] == PWR_POWER);
      end
    end
  end

  assign tile_pwr_req_o = tile_pwr_req_q;

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================
  tile_cfg_t [N_TILES-1:0] tile_cfg_q;
  bank_cfg_t [N_TILES-1:0] bank_cfg_q;
  logic      [N_TILES-1:0] sync_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < N_TILES; t++) begin
        tile_cfg_q[t].part  <= reset_entry(0);
        tile_cfg_q[t].epoch <= '0;
        bank_cfg_q[t].owned <= 1'b1;
        bank_cfg_q[t].owner <= '0;
        bank_cfg_q[t].epoch <= '0;
      end
      sync_valid_q <= '1;
    end else begin
      for (int unsigned t = 0; t < N_TILES; t++) begin
        tile_cfg_q[t].part  <= part_q[tile_part_q[t]];
        tile_cfg_q[t].epoch <= epoch_q;
        bank_cfg_q[t].owned <= bank_owned_q[t];
        bank_cfg_q[t].owner <= bank_owner_q[t];
        bank_cfg_q[t].epoch <= epoch_q;
        sync_valid_q[t]     <= member_q[t] && (pwr_q[t] == PWR_ON);
      end
    end
  end

  // ==========================================================================
  // Acknowledge tracking
  // ==========================================================================
  // Epoch 0 is the reset epoch and every receiver also resets its
  // acknowledge to 0. Acknowledges are therefore counted only after the
  // settle time that follows a change of the driven configuration.
  epoch_t [N_TILES-1:0] tile_ack_q;
  epoch_t [N_TILES-1:0] bank_ack_q;
  epoch_t               sys_ack_q;
  epoch_t               sync_ack_q;
  logic   [N_TILES-1:0] tile_quiesced_q;
  logic   [N_TILES-1:0] tile_stopped_q;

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
    end else begin
      sys_ack_q  <= sys_ctrl.ack_epoch;
      sync_ack_q <= sync_ctrl.ack_epoch;
    end
  end

  logic [SETTLE_W-1:0] settle_q;
  logic                cfg_wait_q;
  logic                all_acked;

  always_comb begin
    all_acked = (settle_q == '0) && (sys_ack_q == epoch_q) && (sync_ack_q == epoch_q);
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (tile_ack_q[t] != epoch_q || bank_ack_q[t] != epoch_q) begin
        all_acked = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q   <= SETTLE_W'(ACK_SETTLE);
      cfg_wait_q <= 1'b1;
    end else begin
      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (cfg_wait_q && all_acked) begin
        cfg_wait_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Register bus
  // ==========================================================================
  logic        ready_q;
  logic        req_fire;
  logic        rsp_valid_q;
  logic [31:0] rsp_rdata_q;
  logic        rsp_err_q;

  assign req_fire = reg_bus.req_valid && ready_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign reg_bus.req_ready = ready_q;
  assign reg_bus.rsp_valid = rsp_valid_q;
  assign reg_bus.rsp_rdata = rsp_rdata_q;
  assign reg_bus.rsp_err   = rsp_err_q;

  // Decode
  logic                  in_tile_block;
  logic [TILE_IDX_W-1:0] reg_tile;
  logic [           4:0] reg_offset;

  assign in_tile_block = (reg_bus.req_addr >= REG_TILE_BASE) && (reg_bus.req_addr < TILE_END);
  assign reg_tile      = reg_bus.req_addr[5+:TILE_IDX_W];
  assign reg_offset    = reg_bus.req_addr[4:0];

  // ==========================================================================
  // Tile control registers
  // ==========================================================================
  logic [N_TILES-1:0][XLEN-1:0] start_addr_q;
  logic [N_TILES-1:0][XLEN-1:0] start_pc_q;
  logic [N_TILES-1:0]           start_q;
  logic [N_TILES-1:0]           halt_q;

  logic                         access_ok;
  logic [       31:0]           read_data;
  logic                         ctrl_conflict;
  logic                         tile_blocked;

  logic [2:0]                   ctrl_action;
  logic [N_TILES-1:0]           started_q;
  logic                         tile_halted;
  logic                         start_refused;

  // At most one action per write, and START only on a halted tile
  assign ctrl_action   = reg_bus.req_wdata[2:0] & {3{reg_bus.req_wstrb[0]}};
  assign ctrl_conflict = (ctrl_action & (ctrl_action - 3'd1)) != '0;
  assign tile_halted   = halt_q[reg_tile] && tile_stopped_q[reg_tile];
  assign start_refused = ctrl_action[TCTRL_START] && !tile_halted;
  assign tile_blocked = tile_rst_q[reg_tile] || (pwr_q[reg_tile] != PWR_ON);

  always_comb begin
    access_ok = 1'b0;
    read_data = '0;
    if (in_tile_block) begin
      unique case (reg_offset)
        TREG_START_LO: begin
          access_ok = 1'b1;
          read_data = start_addr_q[reg_tile][31:0];
        end
        TREG_START_HI: begin
          access_ok = 1'b1;
          read_data = start_addr_q[reg_tile][63:32];
        end
        TREG_CTRL: begin
          access_ok = !reg_bus.req_write || (!ctrl_conflict && !tile_blocked && !start_refused);
        end
        TREG_STATUS: begin
          access_ok = 1'b1;
          read_data[TSTAT_HALTED]   = tile_halted;
          read_data[TSTAT_QUIESCED] = tile_quiesced_q[reg_tile];
          read_data[TSTAT_RESET]    = tile_rst_q[reg_tile];
          read_data[TSTAT_PWR_LSB+:2] = pwr_q[reg_tile];
        end
        default: begin
          access_ok = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
      rsp_err_q   <= 1'b0;
    end else begin
      rsp_valid_q <= req_fire;
      rsp_rdata_q <= (req_fire && access_ok && !reg_bus.req_write) ? read_data : '0;
      rsp_err_q   <= req_fire && !access_ok;
    end
  end

  // Tile control actions
  logic write_ok;
  assign write_ok = req_fire && access_ok && reg_bus.req_write;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_addr_q <= '0;
      start_pc_q   <= '0;
      start_q      <= '0;
      halt_q       <= '1;
      started_q    <= '0;
    end else begin
      start_q <= '0;
      for (int unsigned t = 0; t < N_TILES; t++) begin
        if (write_ok && reg_tile == TILE_IDX_W'(t)) begin
          for (int unsigned b = 0; b < 4; b++) begin
            if (reg_offset == TREG_START_LO && reg_bus.req_wstrb[b]) begin
              start_addr_q[t][8*b+:8] <= reg_bus.req_wdata[8*b+:8];
            end
            if (reg_offset == TREG_START_HI && reg_bus.req_wstrb[b]) begin
              start_addr_q[t][32+8*b+:8] <= reg_bus.req_wdata[8*b+:8];
            end
          end
          if (reg_offset == TREG_CTRL) begin
            if (ctrl_action[TCTRL_START]) begin
              start_q[t]    <= 1'b1;
              start_pc_q[t] <= start_addr_q[t];
              halt_q[t]     <= 1'b0;
              started_q[t]  <= 1'b1;
            end
            if (ctrl_action[TCTRL_RESUME] && started_q[t]) begin
              halt_q[t] <= 1'b0;
            end
            if (ctrl_action[TCTRL_HALT]) begin
              halt_q[t] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sideband outputs
  // ==========================================================================
  for (genvar t = 0; t < N_TILES; t++) begin : g_tile_out
    assign tile_ctrl[t].cfg      = tile_cfg_q[t];
    assign tile_ctrl[t].quiesce  = 1'b0;
    assign tile_ctrl[t].halt     = halt_q[t];
    assign tile_ctrl[t].start    = start_q[t];
    assign tile_ctrl[t].start_pc = start_pc_q[t];
    assign tile_ctrl[t].clk_en   = tile_clk_en_q[t];
    assign tile_ctrl[t].iso      = tile_iso_q[t];
    assign tile_ctrl[t].rst      = tile_rst_q[t];
    assign bank_ctrl[t].cfg      = bank_cfg_q[t];
  end

  logic [MAX_NODES-1:0]             sync_valid_full;
  logic [MAX_NODES-1:0][PART_W-1:0] sync_part_full;

  always_comb begin
    sync_valid_full = '0;
    sync_part_full  = '0;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      sync_valid_full[t] = sync_valid_q[t];
      sync_part_full[t]  = tile_part_q[t];
    end
  end

  assign sync_ctrl.tile_valid = sync_valid_full;
  assign sync_ctrl.tile_part  = sync_part_full;
  assign sync_ctrl.draining   = '0;
  assign sync_ctrl.epoch      = epoch_q;

  assign sys_ctrl.part        = part_q;
  assign sys_ctrl.epoch       = epoch_q;
  assign sys_ctrl.dma_hold    = '0;

  assign irq_o                = '0;

  // The DMA status inputs matter once commits classify channels
  logic unused_inputs;
  assign unused_inputs = ^{tile_pwr_ack_i, sys_ctrl.dma_idle, sys_ctrl.dma_part,
                           reg_bus.req_addr[REG_AW-1:5+TILE_IDX_W]};

endmodule
