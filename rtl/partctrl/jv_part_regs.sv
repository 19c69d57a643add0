// ============================================================================
// jv_part_regs.sv : Partition and tile control registers
// ============================================================================

module jv_part_regs
  import jv_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned N_PART  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    jv_reg_if.sub reg_bus,

    // Shadow table
    output part_cfg_t [ N_PART-1:0]              shadow_part_o,
    output logic      [ N_PART-1:0][N_TILES-1:0] shadow_members_o,
    output logic      [N_TILES-1:0][        1:0] shadow_pwr_o,
    output logic      [N_TILES-1:0]              shadow_action_o,
    output logic      [N_TILES-1:0]              shadow_reset_o,
    output logic      [       15:0]              drain_timeout_o,
    output logic      [       15:0]              pwr_timeout_o,
    output logic                                 commit_o,
    output logic                                 abort_o,

    // Sequencer state
    input logic                                    busy_i,
    input logic                                    ack_wait_i,
    input part_result_e                            result_i,
    input epoch_t                                  epoch_i,
    input logic                                    reset_clear_i,
    input part_cfg_t    [ N_PART-1:0]              active_part_i,
    input logic         [ N_PART-1:0][N_TILES-1:0] active_members_i,
    input pwr_state_e   [N_TILES-1:0]              active_pwr_i,
    input logic         [N_TILES-1:0]              active_action_i,

    // Tile control
    input  logic [N_TILES-1:0]           tile_stopped_i,
    input  logic [N_TILES-1:0]           tile_quiesced_i,
    input  logic [N_TILES-1:0]           tile_quiesce_i,
    input  logic [N_TILES-1:0]           tile_rst_i,
    input  logic [N_TILES-1:0]           halt_set_i,
    input  logic [N_TILES-1:0]           restart_i,
    output logic [N_TILES-1:0]           halt_o,
    output logic [N_TILES-1:0]           start_o,
    output logic [N_TILES-1:0][XLEN-1:0] start_pc_o
);

  localparam int unsigned TILE_IDX_W = $clog2(N_TILES);
  localparam int unsigned PART_IDX_W = $clog2(N_PART);
  localparam logic [REG_AW-1:0] TILE_END = REG_TILE_BASE + REG_AW'(N_TILES * TILE_REG_STRIDE);
  localparam logic [REG_AW-1:0] PART_END = REG_PART_BASE + REG_AW'(N_PART * PART_REG_STRIDE);
  localparam logic [REG_AW-1:0] TCFG_END = REG_TILE_CFG + REG_AW'(N_TILES * 4);
  localparam logic [15:0] DRAIN_TIMEOUT_RESET = 16'd4096;
  localparam logic [15:0] PWR_TIMEOUT_RESET = 16'd1024;

  // ==========================================================================
  // Bus handshake
  // ==========================================================================
  logic        ready_q;
  logic        req_fire;
  logic        rsp_valid_q;
  logic [31:0] rsp_rdata_q;
  logic        rsp_err_q;
  logic        busy;

  assign req_fire = reg_bus.req_valid && ready_q;

  // A COMMIT accepted last cycle already closes the shadow table
  assign busy = busy_i || commit_o;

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

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic [    REG_AW-1:0] addr;
  logic [          31:0] wdata;
  logic [           3:0] wstrb;
  logic                  write;
  logic                  in_tile_block;
  logic                  in_part_block;
  logic                  in_tile_cfg;
  logic [TILE_IDX_W-1:0] reg_tile;
  logic [           4:0] reg_offset;
  logic [PART_IDX_W-1:0] reg_part;
  logic [           5:0] part_offset;
  logic [TILE_IDX_W-1:0] cfg_tile;

  assign addr          = {reg_bus.req_addr[REG_AW-1:2], 2'b00};
  assign wdata         = reg_bus.req_wdata;
  assign wstrb         = reg_bus.req_wstrb;
  assign write         = reg_bus.req_write;
  assign in_tile_block = (addr >= REG_TILE_BASE) && (addr < TILE_END);
  assign in_part_block = (addr >= REG_PART_BASE) && (addr < PART_END);
  assign in_tile_cfg   = (addr >= REG_TILE_CFG) && (addr < TCFG_END);
  assign reg_tile      = addr[5+:TILE_IDX_W];
  assign reg_offset    = addr[4:0];
  assign reg_part      = addr[6+:PART_IDX_W];
  assign part_offset   = addr[5:0];
  assign cfg_tile      = addr[2+:TILE_IDX_W];

  // ==========================================================================
  // Storage
  // ==========================================================================
  part_cfg_t [ N_PART-1:0]              shadow_part_q;
  logic      [ N_PART-1:0][N_TILES-1:0] shadow_members_q;
  logic      [N_TILES-1:0][        1:0] shadow_pwr_q;
  logic      [N_TILES-1:0]              shadow_action_q;
  logic      [N_TILES-1:0]              shadow_reset_q;
  logic      [       15:0]              drain_timeout_q;
  logic      [       15:0]              pwr_timeout_q;

  logic      [N_TILES-1:0][   XLEN-1:0] start_addr_q;
  logic      [N_TILES-1:0]              start_q;
  logic      [N_TILES-1:0]              halt_q;
  logic      [N_TILES-1:0]              reset_stop_q;
  logic      [N_TILES-1:0]              started_q;

  // ==========================================================================
  // Access check and read data
  // ==========================================================================
  logic                                 access_ok;
  logic      [       31:0]              read_data;
  logic      [        2:0]              ctrl_action;
  logic                                 ctrl_conflict;
  logic                                 tile_off;
  logic                                 tile_blocked;
  logic                                 tile_halted;
  logic                                 start_refused;
  /* verilator lint_off UNUSEDSIGNAL */
  part_cfg_t                            part_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_action   = wdata[2:0] & {3{wstrb[0]}};
  assign ctrl_conflict = (ctrl_action & (ctrl_action - 3'd1)) != '0;
  assign tile_off      = tile_rst_i[reg_tile] || (active_pwr_i[reg_tile] != PWR_ON);
  assign tile_blocked  = tile_off || tile_quiesce_i[reg_tile];
  assign tile_halted   = (halt_q[reg_tile] && (tile_stopped_i[reg_tile] || reset_stop_q[reg_tile]))
                         || tile_off;
  assign start_refused = ctrl_action[TCTRL_START] && !tile_halted;
  assign part_entry    = shadow_part_q[reg_part];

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
          access_ok = !write || (!ctrl_conflict && !tile_blocked && !start_refused);
        end
        TREG_STATUS: begin
          access_ok                   = 1'b1;
          read_data[TSTAT_HALTED]     = tile_halted;
          read_data[TSTAT_QUIESCED]   = tile_quiesced_i[reg_tile] || tile_off;
          read_data[TSTAT_RESET]      = tile_rst_i[reg_tile];
          read_data[TSTAT_PWR_LSB+:2] = active_pwr_i[reg_tile];
        end
        default: begin
          access_ok = 1'b0;
        end
      endcase
    end else if (in_part_block) begin
      access_ok = !write || !busy;
      unique case (part_offset)
        PREG_CTRL: begin
          read_data[0]     = part_entry.valid;
          read_data[6:4]   = part_entry.bank_log2;
          read_data[8]     = part_entry.dram_en;
          read_data[20:16] = part_entry.dram_log2;
        end
        PREG_MEMBERS: read_data[N_TILES-1:0] = shadow_members_q[reg_part];
        PREG_BANKS0:  read_data = part_entry.bank_list[7:0];
        PREG_BANKS1:  read_data = part_entry.bank_list[15:8];
        PREG_DRAM_LO: read_data = part_entry.dram_base[31:0];
        PREG_DRAM_HI: read_data[DRAM_AW-33:0] = part_entry.dram_base[DRAM_AW-1:32];
        default:      access_ok = 1'b0;
      endcase
    end else if (in_tile_cfg) begin
      access_ok    = !write || !busy;
      read_data[1:0] = shadow_pwr_q[cfg_tile];
      read_data[4]   = shadow_action_q[cfg_tile];
      read_data[8]   = shadow_reset_q[cfg_tile];
    end else begin
      unique case (addr)
        REG_COMMIT, REG_ABORT: begin
          access_ok = 1'b1;
        end
        REG_SHADOW_LOAD: begin
          access_ok = !write || !busy;
        end
        REG_PART_STATUS: begin
          access_ok       = 1'b1;
          read_data[0]    = busy;
          read_data[1]    = ack_wait_i;
          read_data[6:4]  = result_i;
          read_data[15:8] = epoch_i;
        end
        REG_DRAIN_TIMEOUT: begin
          access_ok       = !write || !busy;
          read_data[15:0] = drain_timeout_q;
        end
        REG_PWR_TIMEOUT: begin
          access_ok       = !write || !busy;
          read_data[15:0] = pwr_timeout_q;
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
      rsp_rdata_q <= (req_fire && access_ok && !write) ? read_data : '0;
      rsp_err_q   <= req_fire && !access_ok;
    end
  end

  // ==========================================================================
  // Shadow table and timeouts
  // ==========================================================================
  logic write_ok;
  logic act_bit;

  assign write_ok = req_fire && access_ok && write;
  assign act_bit  = wdata[0] && wstrb[0];

  function automatic part_cfg_t reset_entry(int unsigned p);
    part_cfg_t entry;
    entry      = '0;
    entry.part = PART_W'(p);
    if (p == 0) begin
      entry.valid     = 1'b1;
      entry.bank_log2 = 3'($clog2(N_TILES));
      for (int unsigned b = 0; b < N_TILES; b++) begin
        entry.bank_list[b] = BANK_W'(b);
      end
      entry.dram_en   = 1'b1;
      entry.dram_base = RESET_DRAM_BASE;
      entry.dram_log2 = RESET_DRAM_LOG2;
    end
    return entry;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < N_PART; p++) begin
        shadow_part_q[p]    <= reset_entry(p);
        shadow_members_q[p] <= (p == 0) ? '1 : '0;
      end
      shadow_pwr_q    <= '0;
      shadow_action_q <= '0;
      shadow_reset_q  <= '0;
      drain_timeout_q <= DRAIN_TIMEOUT_RESET;
      pwr_timeout_q   <= PWR_TIMEOUT_RESET;
      commit_o        <= 1'b0;
      abort_o         <= 1'b0;
    end else begin
      commit_o <= write_ok && (addr == REG_COMMIT) && act_bit;
      abort_o  <= write_ok && (addr == REG_ABORT) && act_bit;

      if (reset_clear_i) begin
        shadow_reset_q <= '0;
      end

      // Partition entries
      if (write_ok && in_part_block) begin
        for (int unsigned p = 0; p < N_PART; p++) begin
          if (reg_part == PART_IDX_W'(p)) begin
            unique case (part_offset)
              PREG_CTRL: begin
                if (wstrb[0]) begin
                  shadow_part_q[p].valid     <= wdata[0];
                  shadow_part_q[p].bank_log2 <= wdata[6:4];
                end
                if (wstrb[1]) shadow_part_q[p].dram_en <= wdata[8];
                if (wstrb[2]) shadow_part_q[p].dram_log2 <= wdata[20:16];
              end
              PREG_MEMBERS: begin
                for (int unsigned t = 0; t < N_TILES; t++) begin
                  if (wstrb[t/8]) shadow_members_q[p][t] <= wdata[t];
                end
              end
              PREG_BANKS0: begin
                for (int unsigned i = 0; i < 8; i++) begin
                  if (wstrb[i/2]) shadow_part_q[p].bank_list[i] <= wdata[4*i+:4];
                end
              end
              PREG_BANKS1: begin
                for (int unsigned i = 0; i < 8; i++) begin
                  if (wstrb[i/2]) shadow_part_q[p].bank_list[8+i] <= wdata[4*i+:4];
                end
              end
              PREG_DRAM_LO: begin
                for (int unsigned b = 0; b < 4; b++) begin
                  if (wstrb[b]) shadow_part_q[p].dram_base[8*b+:8] <= wdata[8*b+:8];
                end
              end
              PREG_DRAM_HI: begin
                if (wstrb[0]) shadow_part_q[p].dram_base[DRAM_AW-1:32] <= wdata[DRAM_AW-33:0];
              end
              default: ;
            endcase
          end
        end
      end

      // Tile entries
      if (write_ok && in_tile_cfg) begin
        for (int unsigned t = 0; t < N_TILES; t++) begin
          if (cfg_tile == TILE_IDX_W'(t)) begin
            if (wstrb[0]) begin
              shadow_pwr_q[t]    <= wdata[1:0];
              shadow_action_q[t] <= wdata[4];
            end
            if (wstrb[1]) shadow_reset_q[t] <= wdata[8];
          end
        end
      end

      if (write_ok && addr == REG_DRAIN_TIMEOUT) begin
        if (wstrb[0]) drain_timeout_q[7:0] <= wdata[7:0];
        if (wstrb[1]) drain_timeout_q[15:8] <= wdata[15:8];
      end
      if (write_ok && addr == REG_PWR_TIMEOUT) begin
        if (wstrb[0]) pwr_timeout_q[7:0] <= wdata[7:0];
        if (wstrb[1]) pwr_timeout_q[15:8] <= wdata[15:8];
      end

      if (write_ok && addr == REG_SHADOW_LOAD && act_bit) begin
        shadow_part_q    <= active_part_i;
        shadow_members_q <= active_members_i;
        for (int unsigned t = 0; t < N_TILES; t++) begin
          shadow_pwr_q[t] <= active_pwr_i[t];
        end
        shadow_action_q <= active_action_i;
        shadow_reset_q  <= '0;
      end
    end
  end

  assign shadow_part_o    = shadow_part_q;
  assign shadow_members_o = shadow_members_q;
  assign shadow_pwr_o     = shadow_pwr_q;
  assign shadow_action_o  = shadow_action_q;
  assign shadow_reset_o   = shadow_reset_q;
  assign drain_timeout_o  = drain_timeout_q;
  assign pwr_timeout_o    = pwr_timeout_q;

  // ==========================================================================
  // Tile control registers
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_addr_q <= '0;
      start_q      <= '0;
      halt_q       <= '1;
      reset_stop_q <= '1;
      started_q    <= '0;
    end else begin
      start_q <= '0;
      for (int unsigned t = 0; t < N_TILES; t++) begin
        // A tile leaves reset stopped, but its stopped report settles only
        // some cycles later and can drop for a cycle on the way. The reset
        // counts as stopped until the next START, so STATUS reads halted
        // from the first cycle after the reset whatever the report does.
        if (tile_rst_i[t]) begin
          halt_q[t]       <= 1'b1;
          reset_stop_q[t] <= 1'b1;
        end else if (start_q[t]) begin
          reset_stop_q[t] <= 1'b0;
        end

        if (write_ok && in_tile_block && reg_tile == TILE_IDX_W'(t)) begin
          for (int unsigned b = 0; b < 4; b++) begin
            if (reg_offset == TREG_START_LO && wstrb[b]) begin
              start_addr_q[t][8*b+:8] <= wdata[8*b+:8];
            end
            if (reg_offset == TREG_START_HI && wstrb[b]) begin
              start_addr_q[t][32+8*b+:8] <= wdata[8*b+:8];
            end
          end
          if (reg_offset == TREG_CTRL) begin
            if (ctrl_action[TCTRL_START]) begin
              start_q[t]   <= 1'b1;
              halt_q[t]    <= 1'b0;
              started_q[t] <= 1'b1;
            end
            if (ctrl_action[TCTRL_RESUME] && started_q[t]) begin
              halt_q[t] <= 1'b0;
            end
            if (ctrl_action[TCTRL_HALT]) begin
              halt_q[t] <= 1'b1;
            end
          end
        end

        // A CTRL write is refused while quiesce is raised, so these never meet one
        if (halt_set_i[t] || restart_i[t]) begin
          halt_q[t] <= 1'b1;
        end
        if (restart_i[t]) begin
          started_q[t] <= 1'b0;
        end
      end
    end
  end

  // The start address drives start_pc without a copy. A write to it accepted
  // in the cycle of the start pulse takes effect after the pulse, so the
  // pulse carries the address the tile was started with.
  assign halt_o     = halt_q;
  assign start_o    = start_q;
  assign start_pc_o = start_addr_q;

  // Address bits above the register space and below the word are not decoded
  logic unused_inputs;
  assign unused_inputs = ^{addr[REG_AW-1:12], reg_bus.req_addr[1:0]};

endmodule
