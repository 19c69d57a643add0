// ============================================================================
// tb_partctrl.sv : Unit testbench of the partition controller
// ============================================================================

module tb_partctrl;
  import jv_pkg::*;

  localparam int unsigned MESH_COLS = 4;
  localparam int unsigned MESH_ROWS = 4;
  localparam int unsigned N_TILES = MESH_COLS * MESH_ROWS;
  localparam int unsigned N_PART = n_partitions(N_TILES);
  localparam int unsigned WATCHDOG = 200_000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  jv_tile_ctrl_if tile_if[N_TILES] ();
  jv_bank_ctrl_if bank_if[N_TILES] ();
  jv_sys_ctrl_if sys_if ();
  jv_sync_ctrl_if sync_if ();
  jv_reg_if reg_if ();

  logic [N_TILES-1:0] pwr_req;
  logic [N_TILES-1:0] pwr_ack;
  logic [        1:0] irq;

  jv_part_ctrl #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .tile_ctrl     (tile_if),
      .bank_ctrl     (bank_if),
      .sys_ctrl      (sys_if),
      .sync_ctrl     (sync_if),
      .reg_bus       (reg_if),
      .tile_pwr_req_o(pwr_req),
      .tile_pwr_ack_i(pwr_ack),
      .irq_o         (irq)
  );

  int unsigned seed;
  string       test;
  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: test %s ran past %0d cycles", test, WATCHDOG);
    end
  end

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // ==========================================================================
  // Receiver models
  // ==========================================================================
  // Every receiver registers the configuration it is sent and acknowledges
  // its epoch after a random delay. hold_* makes a receiver report a stale
  // epoch instead, as one that has not yet taken the configuration would.
  localparam epoch_t STALE_ACK = 8'hA5;
  logic        [N_TILES-1:0] hold_tile_ack = '0;
  // freeze_tile_ack keeps a tile reporting the epoch it last took
  logic        [N_TILES-1:0] freeze_tile_ack = '0;
  logic        [N_TILES-1:0] hold_bank_ack = '0;
  logic                      hold_sys_ack = 1'b0;
  logic                      hold_sync_ack = 1'b0;
  logic        [N_TILES-1:0] tile_quiesced = '0;
  // A tile in hold_busy never reports quiesced, as one with a long access
  logic        [N_TILES-1:0] hold_busy = '0;
  logic        [N_TILES-1:0] model_quiesced;

  int unsigned               start_count          [N_TILES];
  logic        [   XLEN-1:0] start_seen_pc        [N_TILES];

  for (genvar t = 0; t < N_TILES; t++) begin : g_rx
    tile_cfg_t   tile_cfg_q;
    bank_cfg_t   bank_cfg_q;
    epoch_t      tile_ack;
    epoch_t      bank_ack;
    int unsigned tile_delay;
    int unsigned bank_delay;
    int unsigned stop_delay;
    logic        stopped;
    int unsigned quiesce_age;

    always @(posedge clk) begin
      if (!rst_n || tile_if[t].rst) begin
        quiesce_age       <= 0;
        model_quiesced[t] <= 1'b0;
      end else if (tile_if[t].clk_en) begin
        if (tile_if[t].quiesce && !hold_busy[t]) begin
          quiesce_age <= quiesce_age + 1;
        end else begin
          quiesce_age <= 0;
        end
        model_quiesced[t] <= tile_if[t].quiesce && !hold_busy[t] && quiesce_age >= 2;
      end
    end

    always @(posedge clk) begin
      if (!rst_n || tile_if[t].rst) begin
        tile_cfg_q <= '0;
        tile_ack   <= '0;
        tile_delay <= 0;
      end else begin
        if (tile_if[t].clk_en) begin
          tile_cfg_q <= tile_if[t].cfg;
        end

        if (tile_if[t].clk_en && tile_cfg_q.epoch != tile_ack && !hold_tile_ack[t]
            && !freeze_tile_ack[t]) begin
          if (tile_delay == 0) begin
            tile_delay <= 1 + $urandom_range(0, 7);
          end else if (tile_delay == 1) begin
            tile_ack   <= tile_cfg_q.epoch;
            tile_delay <= 0;
          end else begin
            tile_delay <= tile_delay - 1;
          end
        end
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        bank_cfg_q <= '0;
        bank_ack   <= '0;
        bank_delay <= 0;
      end else begin
        bank_cfg_q <= bank_if[t].cfg;
        if (bank_cfg_q.epoch != bank_ack && !hold_bank_ack[t]) begin
          if (bank_delay == 0) begin
            bank_delay <= 1 + $urandom_range(0, 7);
          end else if (bank_delay == 1) begin
            bank_ack   <= bank_cfg_q.epoch;
            bank_delay <= 0;
          end else begin
            bank_delay <= bank_delay - 1;
          end
        end
      end
    end

    always @(posedge clk) begin
      if (!rst_n || tile_if[t].rst) begin
        stopped    <= 1'b0;
        stop_delay <= 0;
      end else begin
        // The core stops a few cycles after halt rises
        if (tile_if[t].halt != stopped) begin
          if (stop_delay == 0) begin
            stop_delay <= 1 + $urandom_range(0, 4);
          end else if (stop_delay == 1) begin
            stopped    <= tile_if[t].halt;
            stop_delay <= 0;
          end else begin
            stop_delay <= stop_delay - 1;
          end
        end

        if (tile_if[t].start) begin
          start_count[t]++;
          start_seen_pc[t] = tile_if[t].start_pc;
        end
      end
    end

    // Isolation clamps the tile outputs to 0, as in the node
    assign tile_if[t].ack_epoch = tile_if[t].iso ? '0 : (hold_tile_ack[t] ? STALE_ACK : tile_ack);
    assign tile_if[t].quiesced  = !tile_if[t].iso && (tile_quiesced[t] || model_quiesced[t]);
    assign tile_if[t].stopped   = !tile_if[t].iso && stopped;
    assign bank_if[t].ack_epoch = hold_bank_ack[t] ? STALE_ACK : bank_ack;
  end

  epoch_t sys_ack;
  epoch_t sync_ack;

  always @(posedge clk) begin
    if (!rst_n) begin
      sys_ack  <= '0;
      sync_ack <= '0;
    end else begin
      if (!hold_sys_ack && $urandom_range(0, 3) == 0) begin
        sys_ack <= sys_if.epoch;
      end
      if (!hold_sync_ack && $urandom_range(0, 3) == 0) begin
        sync_ack <= sync_if.epoch;
      end
    end
  end

  assign sys_if.ack_epoch  = hold_sys_ack ? STALE_ACK : sys_ack;
  // DMA channels: idle unless a test keeps one busy
  logic [3:0]             dma_busy = '0;
  logic [3:0][PART_W-1:0] dma_part = '0;

  assign sys_if.dma_idle   = ~dma_busy;
  assign sys_if.dma_part   = dma_part;
  assign sync_if.ack_epoch = hold_sync_ack ? STALE_ACK : sync_ack;

  // Power switch: the acknowledge follows the request after a few cycles
  // unless pwr_stuck holds it where it is
  logic [N_TILES-1:0] pwr_stuck = '0;
  // Acknowledge driven while the array is in reset
  logic [N_TILES-1:0] ack_at_reset = '0;

  for (genvar t = 0; t < N_TILES; t++) begin : g_pwr
    int unsigned pwr_delay;
    logic        ack;

    always @(posedge clk) begin
      if (!rst_n) begin
        ack       <= ack_at_reset[t];
        pwr_delay <= 0;
      end else if (pwr_req[t] != ack && !pwr_stuck[t]) begin
        if (pwr_delay == 0) begin
          pwr_delay <= 1 + $urandom_range(0, 5);
        end else if (pwr_delay == 1) begin
          ack       <= pwr_req[t];
          pwr_delay <= 0;
        end else begin
          pwr_delay <= pwr_delay - 1;
        end
      end
    end

    assign pwr_ack[t] = ack;
  end

  // ==========================================================================
  // Register bus
  // ==========================================================================
  logic                req_valid = 1'b0;
  logic                req_write = 1'b0;
  logic [  REG_AW-1:0] req_addr = '0;
  logic [  REG_DW-1:0] req_wdata = '0;
  logic [REG_DW/8-1:0] req_wstrb = '0;

  assign reg_if.req_valid = req_valid;
  assign reg_if.req_write = req_write;
  assign reg_if.req_addr  = req_addr;
  assign reg_if.req_wdata = req_wdata;
  assign reg_if.req_wstrb = req_wstrb;

  // Every accepted request gets exactly one response, the cycle after
  int unsigned outstanding;
  logic        rst_seen = 1'b0;

  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n) begin
      outstanding <= 0;
    end
    if (!rst_n && rst_seen) begin
      if (reg_if.req_ready) begin
        fail("register bus ready during reset");
      end
      if (reg_if.rsp_valid) begin
        fail("register response during reset");
      end
    end
    if (rst_n) begin
      if (reg_if.rsp_valid && outstanding == 0) begin
        fail("register response without a request");
      end
      outstanding <= outstanding + (reg_if.req_valid && reg_if.req_ready ? 1 : 0)
                     - (reg_if.rsp_valid ? 1 : 0);
    end
  end

  task automatic reg_access(input logic write, input logic [REG_AW-1:0] addr,
                            input logic [31:0] wdata, input logic [3:0] wstrb,
                            output logic [31:0] rdata, output logic err);
    int unsigned wait_cycles;
    @(negedge clk);
    req_valid = 1'b1;
    req_write = write;
    req_addr = addr;
    req_wdata = wdata;
    req_wstrb = wstrb;
    wait_cycles = 0;
    @(posedge clk);
    while (!reg_if.req_ready) begin
      wait_cycles++;
      if (wait_cycles > 100) begin
        $fatal(1, "register request at %h never accepted", addr);
      end
      @(posedge clk);
    end
    @(negedge clk);
    req_valid = 1'b0;
    req_write = 1'b0;
    req_wdata = $urandom();
    if (!reg_if.rsp_valid) begin
      $fatal(1, "no response the cycle after the request at %h", addr);
    end
    rdata = reg_if.rsp_rdata;
    err   = reg_if.rsp_err;
  endtask

  task automatic reg_write(input logic [REG_AW-1:0] addr, input logic [31:0] wdata,
                           input logic expect_err = 1'b0, input logic [3:0] wstrb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    reg_access(1'b1, addr, wdata, wstrb, rdata, err);
    if (err !== expect_err) begin
      fail($sformatf("write %h: error %b, expected %b", addr, err, expect_err));
    end
  endtask

  task automatic reg_read(input logic [REG_AW-1:0] addr, output logic [31:0] rdata,
                          input logic expect_err = 1'b0);
    logic err;
    reg_access(1'b0, addr, '0, '0, rdata, err);
    if (err !== expect_err) begin
      fail($sformatf("read %h: error %b, expected %b", addr, err, expect_err));
    end
  endtask

  function automatic logic [REG_AW-1:0] tile_reg(int unsigned tile, logic [4:0] offset);
    return REG_TILE_BASE + REG_AW'(tile * TILE_REG_STRIDE) + REG_AW'(offset);
  endfunction

  // Registers of the partition range
  function automatic logic part_mapped(logic [REG_AW-1:0] addr);
    if (addr >= REG_PART_BASE && addr < REG_PART_BASE + REG_AW'(N_PART * PART_REG_STRIDE)) begin
      return addr[5:0] <= PREG_DRAM_HI;
    end
    if (addr >= REG_TILE_CFG && addr < REG_TILE_CFG + REG_AW'(4 * N_TILES)) return 1'b1;
    return addr inside {REG_COMMIT, REG_PART_STATUS, REG_DRAIN_TIMEOUT, REG_PWR_TIMEOUT,
                        REG_SHADOW_LOAD, REG_ABORT};
  endfunction

  // ==========================================================================
  // Expected reset configuration
  // ==========================================================================
  function automatic part_cfg_t expected_entry(int unsigned p);
    part_cfg_t entry;
    entry = '0;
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

  tile_cfg_t tile_cfg_now    [N_TILES];
  bank_cfg_t bank_cfg_now    [N_TILES];
  logic      tile_halt_now   [N_TILES];
  logic      tile_clk_now    [N_TILES];
  logic      tile_iso_now    [N_TILES];
  logic      tile_rst_now    [N_TILES];
  logic      tile_quiesce_now[N_TILES];

  for (genvar t = 0; t < N_TILES; t++) begin : g_probe
    assign tile_cfg_now[t]     = tile_if[t].cfg;
    assign bank_cfg_now[t]     = bank_if[t].cfg;
    assign tile_halt_now[t]    = tile_if[t].halt;
    assign tile_clk_now[t]     = tile_if[t].clk_en;
    assign tile_iso_now[t]     = tile_if[t].iso;
    assign tile_rst_now[t]     = tile_if[t].rst;
    assign tile_quiesce_now[t] = tile_if[t].quiesce;
  end

  task automatic check_reset_table();
    part_cfg_t entry;
    entry = expected_entry(0);
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (tile_cfg_now[t].part !== entry || tile_cfg_now[t].epoch !== '0) begin
        fail($sformatf("tile %0d configuration differs from the reset table", t));
      end
      if (bank_cfg_now[t].owned !== 1'b1 || bank_cfg_now[t].owner !== '0
          || bank_cfg_now[t].epoch !== '0) begin
        fail($sformatf("bank %0d configuration differs from the reset table", t));
      end
      if (tile_halt_now[t] !== 1'b1) fail($sformatf("tile %0d not halted after reset", t));
      if (tile_clk_now[t] !== 1'b1 || tile_iso_now[t] !== 1'b0 || tile_rst_now[t] !== 1'b0) begin
        fail($sformatf("tile %0d power controls differ from a powered tile", t));
      end
      if (tile_quiesce_now[t] !== 1'b0) fail($sformatf("tile %0d quiesced after reset", t));
      if (sync_if.tile_valid[t] !== 1'b1 || sync_if.tile_part[t] !== '0
          || sync_if.draining[t] !== 1'b0) begin
        fail($sformatf("sync entry of tile %0d differs from the reset table", t));
      end
    end
    for (int unsigned t = N_TILES; t < MAX_NODES; t++) begin
      if (sync_if.tile_valid[t] !== 1'b0) fail("sync entry beyond the mesh is valid");
    end
    for (int unsigned p = 0; p < MAX_PARTITIONS; p++) begin
      entry = expected_entry(p);
      if (p < N_PART && sys_if.part[p] !== entry) begin
        fail($sformatf("system port partition %0d differs from the reset table", p));
      end
      if (p >= N_PART && sys_if.part[p].valid !== 1'b0) begin
        fail($sformatf("partition %0d beyond the table is valid", p));
      end
    end
    if (sys_if.epoch !== '0 || sync_if.epoch !== '0) fail("epoch after reset is not 0");
    if (sys_if.dma_hold !== '0) fail("DMA held after reset");
    if (pwr_req !== '0) fail("power request raised after reset");
    if (irq !== '0) fail("interrupt after reset");
  endtask

  task automatic wait_acked(int unsigned limit);
    int unsigned n;
    n = 0;
    while (dut.cfg_wait_q) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        fail("acknowledges not collected in time");
        return;
      end
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_table();
    apply_reset(4);
    @(posedge clk);
    check_reset_table();
    wait_acked(100);
    repeat (20) @(posedge clk);
    check_reset_table();
  endtask

  task automatic test_ack_wait();
    int unsigned victim;
    tile_cfg_t   held_cfg;
    victim = $urandom_range(0, N_TILES - 1);
    for (int unsigned round = 0; round < 4; round++) begin
      hold_tile_ack = '0;
      hold_bank_ack = '0;
      hold_sys_ack  = 1'b0;
      hold_sync_ack = 1'b0;
      case (round)
        0: hold_tile_ack[victim] = 1'b1;
        1: hold_bank_ack[victim] = 1'b1;
        2: hold_sys_ack = 1'b1;
        default: hold_sync_ack = 1'b1;
      endcase

      apply_reset(3);
      held_cfg = tile_cfg_now[victim];
      repeat (60) @(posedge clk);
      if (!dut.cfg_wait_q) fail($sformatf("wait ended without acknowledge (round %0d)", round));
      if (tile_cfg_now[victim] !== held_cfg) fail("configuration moved while waiting");
      hold_tile_ack = '0;
      hold_bank_ack = '0;
      hold_sys_ack  = 1'b0;
      hold_sync_ack = 1'b0;
      wait_acked(100);
      check_reset_table();
    end

    // The settle time keeps the wait up for its full length after reset
    apply_reset(2);
    @(posedge clk);
    if (!dut.cfg_wait_q) fail("acknowledge wait not raised after reset");
    repeat (2) @(posedge clk);
    if (!dut.cfg_wait_q) fail("reset acknowledge taken pulses_before the settle time");
    wait_acked(100);
  endtask

  task automatic test_tile_ctrl();
    logic [31:0] data;
    logic [63:0] pc;
    apply_reset(3);
    wait_acked(100);
    for (int unsigned round = 0; round < 40; round++) begin
      automatic int unsigned t = $urandom_range(0, N_TILES - 1);
      automatic int unsigned pulses_before;
      pc = {$urandom(), $urandom()};
      reg_write(tile_reg(t, TREG_START_LO), pc[31:0]);
      reg_write(tile_reg(t, TREG_START_HI), pc[63:32]);
      reg_read(tile_reg(t, TREG_START_LO), data);
      if (data !== pc[31:0]) fail("START_LO read back");
      reg_read(tile_reg(t, TREG_START_HI), data);
      if (data !== pc[63:32]) fail("START_HI read back");

      // Halted after reset, and STATUS shows it once the tile stops
      repeat (8) @(posedge clk);
      reg_read(tile_reg(t, TREG_STATUS), data);
      if (tile_halt_now[t] && data[TSTAT_HALTED] !== 1'b1) fail("STATUS halted not set");
      if (data[TSTAT_RESET] !== 1'b0 || data[TSTAT_PWR_LSB+:2] !== 2'(PWR_ON)) begin
        fail("STATUS reset or power field");
      end
      if (data[TSTAT_QUIESCED] !== tile_quiesced[t]) fail("STATUS quiesced bit");

      // START pulses once with the start address and drops halt
      pulses_before = start_count[t];
      reg_write(tile_reg(t, TREG_CTRL), 32'(1 << TCTRL_START));
      repeat (2) @(posedge clk);
      if (start_count[t] != pulses_before + 1)
        fail($sformatf("tile %0d start pulses %0d", t, start_count[t] - pulses_before));
      if (start_seen_pc[t] !== pc) fail("start_pc differs from the start address");
      if (tile_halt_now[t] !== 1'b0) fail("halt still raised after START");
      repeat (8) @(posedge clk);
      reg_read(tile_reg(t, TREG_STATUS), data);
      if (data[TSTAT_HALTED] !== 1'b0) fail("STATUS halted after START");

      // HALT, then RESUME without a start pulse
      reg_write(tile_reg(t, TREG_CTRL), 32'(1 << TCTRL_HALT));
      @(posedge clk);
      if (tile_halt_now[t] !== 1'b1) fail("halt not raised by HALT");
      repeat (8) @(posedge clk);
      reg_read(tile_reg(t, TREG_STATUS), data);
      if (data[TSTAT_HALTED] !== 1'b1) fail("STATUS halted after HALT");
      pulses_before = start_count[t];
      reg_write(tile_reg(t, TREG_CTRL), 32'(1 << TCTRL_RESUME));
      repeat (2) @(posedge clk);
      if (tile_halt_now[t] !== 1'b0) fail("halt still raised after RESUME");
      if (start_count[t] != pulses_before) fail("RESUME pulsed start");
      reg_read(tile_reg(t, TREG_CTRL), data);
      if (data !== '0) fail("CTRL reads other than 0");

      // Byte strobes on the start address
      reg_write(tile_reg(t, TREG_START_LO), 32'hA5A5_A5A5, 1'b0, 4'b0010);
      reg_read(tile_reg(t, TREG_START_LO), data);
      if (data !== {pc[31:16], 8'hA5, pc[7:0]}) fail("START_LO byte strobe");
      reg_write(tile_reg(t, TREG_CTRL), 32'(1 << TCTRL_HALT));
      tile_quiesced[t] = $urandom_range(0, 1);
    end
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    apply_reset(3);
    wait_acked(100);
    for (int unsigned t = 0; t < N_TILES; t++) begin
      for (int unsigned offset = 16; offset < 32; offset += 4) begin
        reg_read(tile_reg(t, 5'(offset)), data, 1'b1);
        reg_write(tile_reg(t, 5'(offset)), $urandom(), 1'b1);
      end
      // STATUS is read only: a write answers OKAY and is ignored
      reg_write(tile_reg(t, TREG_STATUS), '1, 1'b0);
    end
    if (N_TILES * TILE_REG_STRIDE < 16'h1000) begin
      reg_read(REG_TILE_BASE + REG_AW'(N_TILES * TILE_REG_STRIDE), data, 1'b1);
      reg_write(REG_TILE_BASE + REG_AW'(N_TILES * TILE_REG_STRIDE), '1, 1'b1);
    end
    for (int unsigned addr = 'h2000; addr < 'h3000; addr += 4 * $urandom_range(1, 9)) begin
      if (!part_mapped(REG_AW'(addr))) begin
        reg_read(REG_AW'(addr), data, 1'b1);
        reg_write(REG_AW'(addr), $urandom(), 1'b1);
      end
    end
    reg_read(16'h0FFC, data, 1'b1);
    reg_read(16'h3000, data, 1'b1);

    // More than one action bit is refused and changes nothing
    reg_write(tile_reg(1, TREG_CTRL), 32'((1 << TCTRL_START) | (1 << TCTRL_HALT)), 1'b1);
    reg_write(tile_reg(1, TREG_CTRL), 32'((1 << TCTRL_RESUME) | (1 << TCTRL_HALT)), 1'b1);
    reg_write(tile_reg(1, TREG_CTRL), 32'((1 << TCTRL_START) | (1 << TCTRL_RESUME)), 1'b1);
    if (tile_halt_now[1] !== 1'b1 || start_count[1] != 0) fail("refused CTRL write had effect");

    // RESUME prior the first START has no effect
    reg_write(tile_reg(1, TREG_CTRL), 32'(1 << TCTRL_RESUME), 1'b0);
    repeat (4) @(posedge clk);
    if (tile_halt_now[1] !== 1'b1) fail("RESUME before START released the tile");

    // Action bits act only with their byte strobe
    reg_write(tile_reg(2, TREG_CTRL), 32'(1 << TCTRL_START), 1'b0, 4'b1110);
    if (start_count[2] != 0) fail("CTRL write without byte 0 had effect");

    // Nothing above changed the tables
    repeat (4) @(posedge clk);
    check_reset_table();
  endtask

  // Random traffic with a reset in the middle of an access
  task automatic test_reset_traffic();
    logic [31:0] data;
    logic        err;
    logic [63:0] start_ref[N_TILES];
    for (int unsigned round = 0; round < 8; round++) begin
      apply_reset(1 + $urandom_range(0, 3));
      for (int unsigned t = 0; t < N_TILES; t++) start_ref[t] = '0;

      // First cycle after reset: the request is held until ready rises
      req_valid = 1'b1;
      req_write = 1'b0;
      req_addr  = tile_reg(round % N_TILES, TREG_STATUS);
      req_wstrb = '0;
      @(posedge clk);
      while (!reg_if.req_ready) @(posedge clk);
      @(negedge clk);
      req_valid = 1'b0;
      if (!reg_if.rsp_valid || reg_if.rsp_err) fail("first access after reset");
      if (reg_if.rsp_rdata[TSTAT_RESET] !== 1'b0) fail("first access after reset data");

      repeat (20 + $urandom_range(
          0, 40
      )) begin
        automatic int unsigned t = $urandom_range(0, N_TILES - 1);
        automatic logic [31:0] value = $urandom();
        if ($urandom_range(0, 1)) begin
          reg_write(tile_reg(t, TREG_START_LO), value);
          start_ref[t][31:0] = value;
        end else begin
          reg_read(tile_reg(t, TREG_START_LO), data);
          if (data !== start_ref[t][31:0]) fail("START_LO under traffic");
        end
      end

      // Reset lands while a request waits or its response is due
      fork
        reg_access(1'b1, tile_reg(3, TREG_START_HI), 32'hDEAD_BEEF, 4'hF, data, err);
      join_none
      repeat ($urandom_range(1, 2)) @(posedge clk);
      #1;
      rst_n = 1'b0;
      disable fork;
      req_valid = 1'b0;
      repeat (3) @(negedge clk);
      if (outstanding != 0) fail("outstanding count not cleared by reset");
      @(posedge clk);
      check_reset_table();
      rst_n = 1'b1;
      @(posedge clk);
      check_reset_table();
      wait_acked(100);
      reg_read(tile_reg(3, TREG_START_HI), data);
      if (data !== '0) fail("START_HI not reset");
    end
  endtask

  // Random accesses against a register reference
  task automatic test_random_regs();
    logic [31:0] data;
    logic [63:0] start_ref[N_TILES];
    logic        halt_ref [N_TILES];
    logic        started_ref[N_TILES];
    apply_reset(3);
    wait_acked(100);
    for (int unsigned t = 0; t < N_TILES; t++) begin
      start_ref[t]   = '0;
      halt_ref[t]    = 1'b1;
      started_ref[t] = 1'b0;
    end
    repeat (600) begin
      automatic int unsigned t = $urandom_range(0, N_TILES - 1);
      automatic int unsigned kind = $urandom_range(0, 5);
      automatic logic [31:0] value = $urandom();
      automatic logic [3:0] strb = 4'($urandom_range(0, 15));
      case (kind)
        0: begin
          reg_write(tile_reg(t, TREG_START_LO), value, 1'b0, strb);
          for (int b = 0; b < 4; b++) if (strb[b]) start_ref[t][8*b+:8] = value[8*b+:8];
        end
        1: begin
          reg_write(tile_reg(t, TREG_START_HI), value, 1'b0, strb);
          for (int b = 0; b < 4; b++) if (strb[b]) start_ref[t][32+8*b+:8] = value[8*b+:8];
        end
        2: begin
          reg_read(tile_reg(t, TREG_START_LO), data);
          if (data !== start_ref[t][31:0]) fail("START_LO random");
          reg_read(tile_reg(t, TREG_START_HI), data);
          if (data !== start_ref[t][63:32]) fail("START_HI random");
        end
        3: begin
          automatic logic [2:0] bits = 3'($urandom_range(1, 7));
          automatic logic multiple = (bits & (bits - 3'd1)) != '0;
          automatic logic refused;
          automatic int unsigned pulses_before = start_count[t];
          // Let the tile settle, so halted follows the halt level
          repeat (12) @(posedge clk);
          refused = multiple || (bits[TCTRL_START] && !halt_ref[t]);
          reg_write(tile_reg(t, TREG_CTRL), 32'(bits), refused);
          if (!refused) begin
            if (bits[TCTRL_HALT]) halt_ref[t] = 1'b1;
            if (bits[TCTRL_START]) begin
              halt_ref[t]    = 1'b0;
              started_ref[t] = 1'b1;
            end
            if (bits[TCTRL_RESUME] && started_ref[t]) halt_ref[t] = 1'b0;
          end
          repeat (2) @(posedge clk);
          if (start_count[t] != pulses_before + ((!refused && bits[TCTRL_START]) ? 1 : 0)) begin
            fail("start pulse count");
          end
          if (!refused && bits[TCTRL_START] && start_seen_pc[t] !== start_ref[t]) begin
            fail("start_pc random");
          end
          if (tile_halt_now[t] !== halt_ref[t]) fail("halt level random");
        end
        4: begin
          repeat (6) @(posedge clk);
          reg_read(tile_reg(t, TREG_STATUS), data);
          if (data[TSTAT_HALTED] !== halt_ref[t]) fail("STATUS halted random");
        end
        default: begin
          automatic logic [REG_AW-1:0] addr = REG_AW'(16'h2000 + 4 * $urandom_range(0, 1023));
          if (!part_mapped(addr)) reg_read(addr, data, 1'b1);
        end
      endcase
    end
  endtask

  // ==========================================================================
  // Commit helpers
  // ==========================================================================
  localparam int unsigned OVERHEAD_LIMIT = 64;

  // Tiles a test allows to see quiesce and draining marks rise
  logic [N_TILES-1:0] expect_affected = '0;
  int unsigned        irq_done_count = 0;
  int unsigned        irq_err_count = 0;

  for (genvar t = 0; t < N_TILES; t++) begin : g_watch
    logic quiesce_seen;
    logic draining_seen;
    always @(posedge clk) begin
      quiesce_seen  <= tile_if[t].quiesce;
      draining_seen <= sync_if.draining[t];
      if (rst_n && tile_if[t].quiesce && !quiesce_seen && !expect_affected[t]) begin
        fail($sformatf("quiesce raised on tile %0d outside the commit", t));
      end
      if (rst_n && sync_if.draining[t] && !draining_seen && !expect_affected[t]) begin
        fail($sformatf("draining mark set on tile %0d outside the commit", t));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && irq[IRQ_PART_DONE]) irq_done_count++;
    if (rst_n && irq[IRQ_PART_ERR]) irq_err_count++;
  end

  function automatic logic [REG_AW-1:0] part_reg(int unsigned p, logic [5:0] offset);
    return REG_PART_BASE + REG_AW'(p * PART_REG_STRIDE) + REG_AW'(offset);
  endfunction

  function automatic logic [REG_AW-1:0] tile_cfg_reg(int unsigned t);
    return REG_TILE_CFG + REG_AW'(4 * t);
  endfunction

  // Partition p with 2**log2 consecutive banks from first
  task automatic set_part(int unsigned p, logic valid, int unsigned log2, int unsigned first,
                          logic [N_TILES-1:0] members);
    logic [63:0] banks;
    banks = '0;
    for (int unsigned i = 0; i < 16; i++) begin
      if (i < (1 << log2)) banks[4*i+:4] = 4'(first + i);
    end
    reg_write(part_reg(p, PREG_CTRL), {11'd0, 5'd31, 7'd0, 1'b1, 1'b0, 3'(log2), 3'd0, valid});
    reg_write(part_reg(p, PREG_MEMBERS), 32'(members));
    reg_write(part_reg(p, PREG_BANKS0), banks[31:0]);
    reg_write(part_reg(p, PREG_BANKS1), banks[63:32]);
    reg_write(part_reg(p, PREG_DRAM_LO), 32'h0);
    reg_write(part_reg(p, PREG_DRAM_HI), 32'(p));
  endtask

  task automatic set_tile(int unsigned t, int unsigned pwr, logic stay_halted = 1'b0,
                          logic reset_req = 1'b0);
    reg_write(tile_cfg_reg(t), {23'd0, reset_req, 3'd0, stay_halted, 2'd0, 2'(pwr)});
  endtask

  task automatic read_status(output logic busy, output int unsigned result,
                             output epoch_t epoch);
    logic [31:0] data;
    reg_read(REG_PART_STATUS, data);
    busy   = data[0];
    result = data[6:4];
    epoch  = data[15:8];
  endtask

  // Write COMMIT and wait for its interrupt. Cycles are counted from the
  // accepted write to the pulse.
  task automatic commit(input int unsigned expected, output int unsigned cycles,
                        input int unsigned limit = 20_000);
    int unsigned done_before;
    int unsigned err_before;
    logic        busy;
    int unsigned result;
    epoch_t      epoch;
    done_before = irq_done_count;
    err_before  = irq_err_count;
    reg_write(REG_COMMIT, 32'h1);
    cycles = 1;
    while (irq_done_count == done_before && irq_err_count == err_before) begin
      @(posedge clk);
      cycles++;
      if (cycles > limit) begin
        fail("commit never ended");
        return;
      end
    end
    @(negedge clk);
    if (expected == PRES_OK && irq_done_count != done_before + 1) fail("no done interrupt");
    if (expected != PRES_OK && irq_err_count != err_before + 1) fail("no error interrupt");
    read_status(busy, result, epoch);
    if (result != expected) begin
      fail($sformatf("commit result %0d, expected %0d", result, expected));
    end
    if (busy) fail("busy after the commit ended");
  endtask

  task automatic start_test();
    apply_reset(3);
    wait_acked(100);
    expect_affected = '0;
    hold_busy       = '0;
    pwr_stuck       = '0;
    freeze_tile_ack = '0;
    dma_busy        = '0;
    dma_part        = '0;
  endtask

  // Two partitions of eight tiles and eight banks each
  task automatic split_two();
    int unsigned cycles;
    set_part(0, 1'b1, 3, 0, 16'h00FF);
    set_part(1, 1'b1, 3, 8, 16'hFF00);
    expect_affected = '1;
    commit(PRES_OK, cycles);
    expect_affected = '0;
  endtask

  // Sideband snapshot for "nothing changed" checks
  typedef struct {
    tile_cfg_t tile_cfg[N_TILES];
    bank_cfg_t bank_cfg[N_TILES];
    logic [N_TILES-1:0] quiesce;
    logic [N_TILES-1:0] clk_en;
    logic [N_TILES-1:0] iso;
    logic [N_TILES-1:0] rst;
    logic [N_TILES-1:0] pwr;
    logic [MAX_NODES-1:0] sync_valid;
    epoch_t epoch;
  } snapshot_t;

  function automatic snapshot_t take_snapshot();
    snapshot_t snap;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      snap.tile_cfg[t] = tile_cfg_now[t];
      snap.bank_cfg[t] = bank_cfg_now[t];
      snap.quiesce[t]  = tile_quiesce_now[t];
      snap.clk_en[t]   = tile_clk_now[t];
      snap.iso[t]      = tile_iso_now[t];
      snap.rst[t]      = tile_rst_now[t];
    end
    snap.pwr        = pwr_req;
    snap.sync_valid = sync_if.tile_valid;
    snap.epoch      = sys_if.epoch;
    return snap;
  endfunction

  task automatic check_unchanged(snapshot_t prior, string what);
    snapshot_t now;
    now = take_snapshot();
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (now.tile_cfg[t] !== prior.tile_cfg[t]) fail($sformatf("%s: tile %0d configuration", what, t));
      if (now.bank_cfg[t] !== prior.bank_cfg[t]) fail($sformatf("%s: bank %0d configuration", what, t));
    end
    if (now.quiesce !== prior.quiesce || now.clk_en !== prior.clk_en || now.iso !== prior.iso
        || now.rst !== prior.rst || now.pwr !== prior.pwr) begin
      fail($sformatf("%s: tile controls changed", what));
    end
    if (now.sync_valid !== prior.sync_valid) fail($sformatf("%s: sync membership changed", what));
    if (now.epoch !== prior.epoch) fail($sformatf("%s: epoch changed", what));
    if (sync_if.draining !== '0 || sys_if.dma_hold !== '0) fail($sformatf("%s: marks left", what));
  endtask

  // ==========================================================================
  // Sequence tests
  // ==========================================================================
  task automatic test_part_regs();
    logic [31:0] data;
    logic [31:0] value;
    int unsigned cycles;
    start_test();

    // Reset values
    reg_read(part_reg(0, PREG_CTRL), data);
    if (data !== {11'd0, RESET_DRAM_LOG2, 7'd0, 1'b1, 1'b0, 3'($clog2(N_TILES)), 3'd0, 1'b1}) begin
      fail($sformatf("PART_CTRL 0 reset %h", data));
    end
    reg_read(part_reg(0, PREG_MEMBERS), data);
    if (data !== 32'((1 << N_TILES) - 1)) fail("PART_MEMBERS 0 reset");
    reg_read(part_reg(0, PREG_BANKS0), data);
    if (data !== 32'h7654_3210) fail("PART_BANKS0 0 reset");
    reg_read(part_reg(0, PREG_BANKS1), data);
    if (data !== 32'hFEDC_BA98) fail("PART_BANKS1 0 reset");
    for (int unsigned p = 1; p < N_PART; p++) begin
      for (int unsigned offset = 0; offset <= PREG_DRAM_HI; offset += 4) begin
        reg_read(part_reg(p, 6'(offset)), data);
        if (data !== '0) fail($sformatf("partition %0d offset %h reset %h", p, offset, data));
      end
    end
    for (int unsigned t = 0; t < N_TILES; t++) begin
      reg_read(tile_cfg_reg(t), data);
      if (data !== '0) fail("TILE_CFG reset");
    end
    reg_read(REG_DRAIN_TIMEOUT, data);
    if (data !== 32'd4096) fail("DRAIN_TIMEOUT reset");
    reg_read(REG_PWR_TIMEOUT, data);
    if (data !== 32'd1024) fail("PWR_TIMEOUT reset");
    reg_read(REG_PART_STATUS, data);
    if (data !== '0) fail($sformatf("PART_STATUS reset %h", data));
    reg_read(REG_COMMIT, data);
    if (data !== '0) fail("COMMIT reads other than 0");

    // Read back with byte strobes
    for (int unsigned round = 0; round < 200; round++) begin
      automatic int unsigned p = $urandom_range(0, N_PART - 1);
      automatic logic [5:0] offset = 6'(4 * $urandom_range(0, 5));
      automatic logic [31:0] prior;
      automatic logic [31:0] mask;
      automatic logic [3:0] strb = 4'($urandom_range(0, 15));
      value = $urandom();
      reg_read(part_reg(p, offset), prior);
      reg_write(part_reg(p, offset), value, 1'b0, strb);
      unique case (offset)
        PREG_CTRL:    mask = 32'h001F_0171;
        PREG_MEMBERS: mask = 32'((1 << N_TILES) - 1);
        PREG_DRAM_HI: mask = 32'h0000_00FF;
        default:      mask = '1;
      endcase
      for (int b = 0; b < 4; b++) begin
        if (!strb[b]) mask[8*b+:8] = '0;
      end
      reg_read(part_reg(p, offset), data);
      if (data !== ((prior & ~mask) | (value & mask))) begin
        fail($sformatf("partition %0d offset %h read back %h", p, offset, data));
      end
    end
    reg_write(tile_cfg_reg(3), 32'hFFFF_FFFF);
    reg_read(tile_cfg_reg(3), data);
    if (data !== 32'h0000_0113) fail($sformatf("TILE_CFG read back %h", data));
    reg_write(REG_PWR_TIMEOUT, 32'hFFFF_1234);
    reg_read(REG_PWR_TIMEOUT, data);
    if (data !== 32'h0000_1234) fail("PWR_TIMEOUT read back");

    // SHADOW_LOAD restores the active table
    reg_write(REG_SHADOW_LOAD, 32'h1);
    reg_read(part_reg(0, PREG_BANKS1), data);
    if (data !== 32'hFEDC_BA98) fail("SHADOW_LOAD banks");
    reg_read(tile_cfg_reg(3), data);
    if (data !== '0) fail("SHADOW_LOAD tile entry");

    // Shadow writes are refused while busy
    split_two();
    reg_write(REG_DRAIN_TIMEOUT, 32'd4096);
    hold_busy[2] = 1'b1;
    set_part(0, 1'b1, 3, 0, 16'h00FB);
    set_part(1, 1'b1, 3, 8, 16'hFF04);
    expect_affected = 16'h0004;
    reg_write(REG_COMMIT, 32'h1);
    repeat (20) @(posedge clk);
    reg_read(REG_PART_STATUS, data);
    if (data[0] !== 1'b1) fail("BUSY not set during a sequence");
    reg_write(part_reg(1, PREG_MEMBERS), 32'h0, 1'b1);
    reg_write(tile_cfg_reg(1), 32'h2, 1'b1);
    reg_write(REG_SHADOW_LOAD, 32'h1, 1'b1);
    reg_write(REG_DRAIN_TIMEOUT, 32'h10, 1'b1);
    reg_write(REG_PWR_TIMEOUT, 32'h10, 1'b1);
    reg_read(part_reg(1, PREG_MEMBERS), data);
    if (data !== 32'hFF04) fail("shadow write while busy had effect");
    hold_busy[2] = 1'b0;
    while (irq == '0) @(posedge clk);
    @(negedge clk);
    reg_read(REG_PART_STATUS, data);
    if (data[6:4] !== 3'(PRES_OK) || data[15:8] !== 8'd2) fail($sformatf("status %h", data));
    reg_write(REG_SHADOW_LOAD, 32'h1);
    reg_read(part_reg(1, PREG_MEMBERS), data);
    if (data !== 32'hFF04) fail("SHADOW_LOAD members after a commit");
    expect_affected = '0;
  endtask

  // One commit per validation rule
  task automatic test_validate();
    snapshot_t   prior;
    int unsigned cycles;
    logic [31:0] data;
    start_test();
    split_two();
    prior = take_snapshot();
    for (int unsigned rule = 0; rule < 11; rule++) begin
      reg_write(REG_SHADOW_LOAD, 32'h1);
      unique case (rule)
        // Partition 2 takes bank 3 of partition 0
        0: set_part(2, 1'b1, 0, 3, '0);
        // Bank 2 listed twice
        1: reg_write(part_reg(0, PREG_BANKS0), 32'h7654_3220);
        // Bank count past the node count
        2: reg_write(part_reg(0, PREG_CTRL), 32'h001F_0151);
        // Member of an invalid partition
        3: reg_write(part_reg(2, PREG_MEMBERS), 32'h0000_0000 | (1 << 0));
        // Tile 3 in two partitions
        4: reg_write(part_reg(1, PREG_MEMBERS), 32'hFF08);
        // DRAM base not aligned to a 1 MiB window
        5: begin
          reg_write(part_reg(1, PREG_CTRL), 32'h0014_0131);
          reg_write(part_reg(1, PREG_DRAM_LO), 32'h0000_1000);
        end
        // DRAM window under 64 bytes
        6: reg_write(part_reg(1, PREG_CTRL), 32'h0005_0131);
        // Power state 3
        7: set_tile(9, 3);
        // Reset of a tile that the shadow gates
        8: set_tile(9, PWR_CLOCK, 1'b0, 1'b1);
        // Reset with power state 3 and an otherwise valid table
        9: set_tile(10, 3, 1'b0, 1'b1);
        // A valid partition whose members are already taken
        default: begin
          set_part(2, 1'b1, 0, 3, 16'h0001);
        end
      endcase
      commit(PRES_INVALID, cycles);
      check_unchanged(prior, $sformatf("invalid rule %0d", rule));
      for (int unsigned t = 0; t < N_TILES; t++) begin
        reg_read(tile_cfg_reg(t), data);
        if (data[8] !== 1'b0) fail("reset request not cleared by a rejected commit");
      end
    end

    // Reset of a tile that the active table gates
    reg_write(REG_SHADOW_LOAD, 32'h1);
    set_tile(12, PWR_CLOCK);
    expect_affected = 16'h1000;
    commit(PRES_OK, cycles);
    prior = take_snapshot();
    set_tile(12, PWR_ON, 1'b0, 1'b1);
    commit(PRES_INVALID, cycles);
    check_unchanged(prior, "reset of a gated tile");
    expect_affected = '0;
  endtask

  // Tiles 2 and 3 move from partition 0 to 1
  task automatic test_move();
    int unsigned cycles;
    epoch_t      epoch_before;
    tile_cfg_t   other_before[N_TILES];
    logic [31:0] data;
    start_test();
    split_two();
    dma_part[0] = 0;
    dma_part[1] = 1;

    // Tile 3 runs, tile 2 is halted
    reg_write(tile_reg(3, TREG_CTRL), 32'(1 << TCTRL_START));
    repeat (10) @(posedge clk);
    epoch_before = sys_if.epoch;
    for (int unsigned t = 0; t < N_TILES; t++) other_before[t] = tile_cfg_now[t];

    set_part(0, 1'b1, 3, 0, 16'h00F3);
    set_part(1, 1'b1, 3, 8, 16'hFF0C);
    set_tile(2, PWR_ON, 1'b1);
    set_tile(3, PWR_ON, 1'b0);
    expect_affected = 16'h000C;
    fork
      commit(PRES_OK, cycles);
      begin
        // No DMA hold for a change of members
        while (irq == '0) begin
          @(posedge clk);
          if (sys_if.dma_hold !== '0) fail("DMA held for a move");
        end
      end
    join
    $display("move: %0d cycles from COMMIT to interrupt", cycles);
    if (cycles > OVERHEAD_LIMIT) fail($sformatf("move took %0d cycles", cycles));

    if (sys_if.epoch !== epoch_t'(epoch_before + 1)) fail("epoch did not advance by one");
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (t == 2 || t == 3) begin
        if (tile_cfg_now[t].part !== sys_if.part[1] || tile_cfg_now[t].epoch !== sys_if.epoch) begin
          fail($sformatf("moved tile %0d configuration", t));
        end
        if (sync_if.tile_part[t] !== 3'd1 || sync_if.tile_valid[t] !== 1'b1) begin
          fail($sformatf("moved tile %0d sync entry", t));
        end
        if (tile_quiesce_now[t] !== 1'b0) fail("moved tile still quiesced");
      end else if (tile_cfg_now[t] !== other_before[t]) begin
        fail($sformatf("unaffected tile %0d configuration changed", t));
      end
    end
    if (tile_halt_now[2] !== 1'b1) fail("tile 2 not halted by its action");
    if (tile_halt_now[3] !== 1'b0) fail("tile 3 did not resume");
    reg_read(tile_cfg_reg(2), data);
    if (data !== 32'h10) fail("TILE_CFG changed by the commit");
    expect_affected = '0;
  endtask

  // Partitions 0 and 1 exchange their banks; channel 1 is slow to idle
  task automatic test_bank_swap();
    int unsigned cycles;
    epoch_t      epoch_before;
    bank_cfg_t   bank_before[N_TILES];
    start_test();
    set_part(0, 1'b1, 2, 0, 16'h00FF);
    set_part(1, 1'b1, 2, 4, 16'hFF00);
    expect_affected = '1;
    commit(PRES_OK, cycles);
    dma_part[0] = 0;
    dma_part[1] = 1;
    dma_part[2] = 2;
    dma_part[3] = 3;
    dma_busy[1] = 1'b1;
    epoch_before = sys_if.epoch;
    for (int unsigned b = 0; b < N_TILES; b++) bank_before[b] = bank_cfg_now[b];

    set_part(0, 1'b1, 2, 4, 16'h00FF);
    set_part(1, 1'b1, 2, 0, 16'hFF00);
    fork
      commit(PRES_OK, cycles);
      begin
        repeat (60) @(posedge clk);
        if (sys_if.dma_hold !== 4'b0011) fail($sformatf("DMA holds %b", sys_if.dma_hold));
        if (sys_if.epoch !== epoch_before) fail("switch before the channel was idle");
        for (int unsigned t = 0; t < N_TILES; t++) begin
          if (tile_quiesce_now[t] !== 1'b1) fail($sformatf("tile %0d not quiesced", t));
        end
        dma_busy[1] = 1'b0;
      end
    join
    for (int unsigned b = 0; b < N_TILES; b++) begin
      if (b < 8) begin
        if (bank_cfg_now[b].owner !== 3'((b < 4) ? 1 : 0) || bank_cfg_now[b].epoch !== sys_if.epoch) begin
          fail($sformatf("bank %0d owner after the swap", b));
        end
      end else if (bank_cfg_now[b] !== bank_before[b]) begin
        fail($sformatf("bank %0d without owner change was sent a configuration", b));
      end
    end
    if (sys_if.dma_hold !== '0) fail("DMA hold left");
    expect_affected = '0;
  endtask

  task automatic test_drain_timeout();
    int unsigned cycles;
    snapshot_t   prior;
    start_test();
    split_two();
    reg_write(REG_DRAIN_TIMEOUT, 32'd50);
    hold_busy[2] = 1'b1;
    prior = take_snapshot();
    set_part(0, 1'b1, 3, 0, 16'h00FB);
    set_part(1, 1'b1, 3, 8, 16'hFF04);
    expect_affected = 16'h0004;
    commit(PRES_DRAIN_TIMEOUT, cycles);
    if (cycles < 50) fail($sformatf("drain timed out after %0d cycles", cycles));
    repeat (2) @(posedge clk);
    check_unchanged(prior, "drain timeout");
    hold_busy[2] = 1'b0;
    commit(PRES_OK, cycles);
    expect_affected = '0;
  endtask

  task automatic test_abort();
    int unsigned cycles;
    snapshot_t   prior;
    logic [31:0] data;
    start_test();
    split_two();

    // ABORT while idle does nothing
    reg_read(REG_PART_STATUS, data);
    reg_write(REG_ABORT, 32'h1);
    repeat (10) @(posedge clk);
    if (irq !== '0 || irq_err_count != 0) fail("ABORT while idle raised an interrupt");
    begin
      logic [31:0] after;
      reg_read(REG_PART_STATUS, after);
      if (after !== data) fail("ABORT while idle changed the status");
    end

    hold_busy[5] = 1'b1;
    prior = take_snapshot();
    set_part(0, 1'b1, 3, 0, 16'h00DF);
    set_part(1, 1'b1, 3, 8, 16'hFF20);
    expect_affected = 16'h0020;
    fork
      commit(PRES_ABORTED, cycles);
      begin
        repeat (40) @(posedge clk);
        reg_write(REG_ABORT, 32'h1);
      end
    join
    repeat (2) @(posedge clk);
    check_unchanged(prior, "abort");

    // ABORT after the switch: the commit completes
    hold_busy[5] = 1'b0;
    hold_sys_ack = 1'b1;
    fork
      commit(PRES_OK, cycles);
      begin
        while (sys_if.epoch == prior.epoch) @(posedge clk);
        repeat (4) @(posedge clk);
        reg_write(REG_ABORT, 32'h1);
        hold_sys_ack = 1'b0;
      end
    join
    expect_affected = '0;
  endtask

  task automatic test_commit_busy();
    int unsigned cycles;
    int unsigned done_before;
    int unsigned err_before;
    logic [31:0] data;
    start_test();
    split_two();
    hold_busy[2] = 1'b1;
    set_part(0, 1'b1, 3, 0, 16'h00FB);
    set_part(1, 1'b1, 3, 8, 16'hFF04);
    expect_affected = 16'h0004;
    done_before = irq_done_count;
    err_before  = irq_err_count;
    reg_write(REG_COMMIT, 32'h1);
    repeat (20) @(posedge clk);
    reg_write(REG_COMMIT, 32'h1);
    reg_write(REG_COMMIT, 32'h1);
    repeat (20) @(posedge clk);
    hold_busy[2] = 1'b0;
    while (irq_done_count == done_before) begin
      @(posedge clk);
      if (irq_err_count != err_before) begin
        fail("error pulse before the running commit ended");
        break;
      end
    end
    reg_read(REG_PART_STATUS, data);
    if (data[0] !== 1'b0 && data[6:4] === 3'(PRES_OK)) begin
      // Read prior the BUSY report: still busy
    end
    repeat (6) @(posedge clk);
    reg_read(REG_PART_STATUS, data);
    if (data[6:4] !== 3'(PRES_BUSY) || data[0] !== 1'b0) fail($sformatf("status after BUSY %h", data));
    if (irq_done_count != done_before + 1 || irq_err_count != err_before + 1) begin
      fail("expected one done and one error pulse");
    end
    if (tile_cfg_now[2].part !== sys_if.part[1]) fail("running commit did not take effect");
    expect_affected = '0;
  endtask

  task automatic test_tile_reset();
    int unsigned cycles;
    int unsigned reset_cycles;
    logic [31:0] data;
    snapshot_t   prior;
    start_test();
    split_two();
    reg_write(tile_reg(4, TREG_CTRL), 32'(1 << TCTRL_START));
    reg_write(tile_reg(6, TREG_CTRL), 32'(1 << TCTRL_START));
    repeat (10) @(posedge clk);
    prior = take_snapshot();
    set_tile(4, PWR_ON, 1'b0, 1'b1);
    expect_affected = 16'h0010;
    reset_cycles = 0;
    fork
      commit(PRES_OK, cycles);
      begin
        logic in_reset;
        in_reset = 1'b0;
        while (irq == '0) begin
          @(posedge clk);
          if (tile_rst_now[4] && tile_clk_now[4]) reset_cycles++;
          // STATUS reads halted as soon as the reset ends
          if (in_reset && !tile_rst_now[4]) begin
            reg_read(tile_reg(4, TREG_STATUS), data);
            if (data[TSTAT_HALTED] !== 1'b1) fail($sformatf("STATUS %h after the reset", data));
          end
          in_reset = tile_rst_now[4];
          for (int unsigned t = 0; t < N_TILES; t++) begin
            if (t != 4 && (tile_rst_now[t] !== 1'b0 || tile_clk_now[t] !== 1'b1
                           || tile_quiesce_now[t] !== 1'b0)) begin
              fail($sformatf("tile %0d disturbed by the reset of tile 4", t));
            end
          end
        end
      end
    join
    $display("tile reset: %0d cycles in reset, %0d from COMMIT to interrupt", reset_cycles, cycles);
    if (reset_cycles < 16) fail($sformatf("tile held in reset %0d cycles", reset_cycles));
    if (cycles > OVERHEAD_LIMIT) fail($sformatf("tile reset took %0d cycles", cycles));
    if (tile_cfg_now[4].epoch !== sys_if.epoch) fail("reset tile not sent the new epoch");
    if (tile_halt_now[4] !== 1'b1) fail("reset tile not halted");
    if (tile_halt_now[6] !== 1'b0) fail("tile 6 stopped by the reset of tile 4");
    reg_read(tile_cfg_reg(4), data);
    if (data[8] !== 1'b0) fail("reset request not cleared");
    // RESUME after a reset has no effect, START restarts
    reg_write(tile_reg(4, TREG_CTRL), 32'(1 << TCTRL_RESUME));
    repeat (4) @(posedge clk);
    if (tile_halt_now[4] !== 1'b1) fail("RESUME after reset released the tile");
    repeat (8) @(posedge clk);
    reg_write(tile_reg(4, TREG_CTRL), 32'(1 << TCTRL_START));
    repeat (2) @(posedge clk);
    if (tile_halt_now[4] !== 1'b0) fail("START after reset refused");
    expect_affected = '0;
  endtask

  task automatic test_power_cycle();
    int unsigned cycles;
    int unsigned reset_cycles;
    logic        req_dropped_early;
    logic [31:0] data;
    start_test();
    split_two();

    // Power-gate tile 6 and clock-gate tile 7
    set_tile(6, PWR_POWER);
    set_tile(7, PWR_CLOCK);
    expect_affected = 16'h00C0;
    commit(PRES_OK, cycles);
    if (tile_clk_now[6] !== 1'b0 || tile_iso_now[6] !== 1'b1 || pwr_req[6] !== 1'b1
        || pwr_ack[6] !== 1'b1) fail("tile 6 not power-gated");
    if (tile_clk_now[7] !== 1'b0 || tile_iso_now[7] !== 1'b0 || pwr_req[7] !== 1'b0) begin
      fail("tile 7 not clock-gated");
    end
    if (sync_if.tile_valid[6] !== 1'b0 || sync_if.tile_valid[7] !== 1'b0) fail("gated tiles valid");
    if (tile_quiesce_now[6] !== 1'b1 || tile_quiesce_now[7] !== 1'b1) fail("gated tile lost quiesce");
    reg_read(tile_reg(6, TREG_STATUS), data);
    if (data[5:0] !== 6'h27) fail($sformatf("STATUS of a power-gated tile %h", data));
    reg_write(tile_reg(6, TREG_CTRL), 32'(1 << TCTRL_RESUME), 1'b1);

    // Wake both, with a move of tile 1 in the same commit
    set_tile(6, PWR_ON);
    set_tile(7, PWR_ON);
    set_part(0, 1'b1, 3, 0, 16'h00FD);
    set_part(1, 1'b1, 3, 8, 16'hFF02);
    expect_affected = 16'h00C2;
    reset_cycles = 0;
    req_dropped_early = 1'b0;
    fork
      commit(PRES_OK, cycles);
      begin
        while (irq == '0) begin
          @(posedge clk);
          if (!pwr_req[6] && !tile_quiesce_now[1]) req_dropped_early = 1'b1;
          if (tile_quiesce_now[1] && !req_dropped_early) fail("quiesce before power-up");
          if (tile_rst_now[6] && tile_clk_now[6]) reset_cycles++;
        end
      end
    join
    if (reset_cycles < 16) fail($sformatf("woken tile in reset %0d cycles", reset_cycles));
    if (tile_iso_now[6] !== 1'b0 || tile_rst_now[6] !== 1'b0 || tile_clk_now[6] !== 1'b1) begin
      fail("tile 6 not powered up");
    end
    if (tile_clk_now[7] !== 1'b1 || tile_quiesce_now[7] !== 1'b0) fail("tile 7 not woken");
    if (tile_halt_now[6] !== 1'b1) fail("woken tile not halted");
    if (tile_cfg_now[6].epoch !== sys_if.epoch || tile_cfg_now[7].epoch !== sys_if.epoch) begin
      fail("woken tiles not configured");
    end
    if (sync_if.tile_valid[6] !== 1'b1 || sync_if.tile_valid[7] !== 1'b1) fail("woken tiles invalid");
    expect_affected = '0;
  endtask

  task automatic test_pwrup_timeout();
    int unsigned cycles;
    snapshot_t   prior;
    start_test();
    split_two();
    set_tile(6, PWR_POWER);
    expect_affected = 16'h0040;
    commit(PRES_OK, cycles);

    // Wake tile 6 with a bank change of partition 1, acknowledge stuck high
    reg_write(REG_PWR_TIMEOUT, 32'd40);
    pwr_stuck[6] = 1'b1;
    prior = take_snapshot();
    set_tile(6, PWR_ON);
    set_part(1, 1'b1, 2, 8, 16'hFF00);
    expect_affected = '0;
    commit(PRES_PWR_TIMEOUT, cycles);
    if (cycles < 40) fail($sformatf("power-up timed out after %0d cycles", cycles));
    repeat (2) @(posedge clk);
    check_unchanged(prior, "power-up timeout");
    pwr_stuck[6] = 1'b0;
  endtask

  task automatic test_gate_timeout();
    int unsigned cycles;
    logic        released_first;
    start_test();
    split_two();
    reg_write(REG_PWR_TIMEOUT, 32'd60);
    pwr_stuck[6] = 1'b1;
    set_tile(6, PWR_POWER);
    set_part(0, 1'b1, 3, 0, 16'h00FB);
    set_part(1, 1'b1, 3, 8, 16'hFF04);
    expect_affected = 16'h0044;
    released_first = 1'b0;
    fork
      commit(PRES_GATE_TIMEOUT, cycles);
      begin
        while (irq == '0) begin
          @(posedge clk);
          if (pwr_req[6] && !tile_quiesce_now[2]) released_first = 1'b1;
          if (pwr_req[6] && tile_quiesce_now[2]) fail("gate handshake before release");
        end
      end
    join
    if (!released_first) fail("moved tile not released during the gate handshake");
    if (tile_iso_now[6] !== 1'b1 || tile_clk_now[6] !== 1'b0 || pwr_req[6] !== 1'b1) begin
      fail("timed-out tile not left isolated with its clock stopped");
    end
    if (tile_cfg_now[2].part !== sys_if.part[1]) fail("new table not in force");
    pwr_stuck[6] = 1'b0;
    expect_affected = '0;
  endtask

  // ==========================================================================
  // Tests from counterexamples
  // ==========================================================================
  // Sequencer state read through the hierarchy, with the encoding of jv_part_seq
  localparam logic [4:0] SEQ_RELEASE = 5'd11;

  logic [4:0] seq_state_seen;

  always @(posedge clk) begin
    seq_state_seen <= dut.u_seq.state_q;
  end

  // A clock-gated member keeps quiesce through an aborted bank change and
  // leaves it only in the release step of the commit that wakes it
  task automatic test_abort_gated();
    int unsigned cycles;
    logic        dropped;
    logic        dropped_in_release;
    start_test();
    split_two();

    set_tile(1, PWR_CLOCK);
    expect_affected = 16'h0002;
    commit(PRES_OK, cycles);
    if (tile_clk_now[1] !== 1'b0 || tile_quiesce_now[1] !== 1'b1) fail("tile 1 not clock-gated");

    // Bank change of partition 0 while tile 2 holds a long access
    reg_write(REG_DRAIN_TIMEOUT, 32'd12);
    hold_busy[2] = 1'b1;
    set_part(0, 1'b1, 2, 0, 16'h00FF);
    expect_affected = 16'h00FF;
    dropped = 1'b0;
    fork
      commit(PRES_DRAIN_TIMEOUT, cycles);
      begin
        while (irq == '0) begin
          @(posedge clk);
          if (tile_quiesce_now[1] !== 1'b1) dropped = 1'b1;
        end
      end
    join
    repeat (20) @(posedge clk);
    if (dropped || tile_quiesce_now[1] !== 1'b1) fail("gated tile 1 lost quiesce in the abort");
    for (int unsigned t = 0; t < 8; t++) begin
      if (t != 1 && tile_quiesce_now[t] !== 1'b0) fail($sformatf("tile %0d still quiesced", t));
    end
    if (tile_clk_now[1] !== 1'b0) fail("abort turned the clock of tile 1 on");

    // Wake tile 1 with the old table otherwise
    hold_busy[2] = 1'b0;
    reg_write(REG_DRAIN_TIMEOUT, 32'd4096);
    reg_write(REG_SHADOW_LOAD, 32'h1);
    set_tile(1, PWR_ON);
    expect_affected    = 16'h0002;
    dropped            = 1'b0;
    dropped_in_release = 1'b0;
    fork
      commit(PRES_OK, cycles);
      begin
        logic was_quiesced;
        was_quiesced = tile_quiesce_now[1];
        while (irq == '0) begin
          @(posedge clk);
          #1;
          if (was_quiesced && !tile_quiesce_now[1]) begin
            if (dropped) fail("tile 1 quiesce fell twice");
            dropped            = 1'b1;
            dropped_in_release = (seq_state_seen == SEQ_RELEASE);
          end
          if (!was_quiesced && tile_quiesce_now[1]) fail("tile 1 quiesce rose again in the wake");
          was_quiesced = tile_quiesce_now[1];
        end
      end
    join
    if (!dropped) fail("tile 1 still quiesced after its wake");
    if (!dropped_in_release) fail("tile 1 left quiesce outside the release step");
    if (tile_clk_now[1] !== 1'b1 || tile_cfg_now[1].epoch !== sys_if.epoch) begin
      fail("tile 1 not woken with the new epoch");
    end
    expect_affected = '0;
  endtask

  // A move follows the release of another move as early as the register bus
  // allows. Tile 2 keeps reporting the stale quiesced level until two cycles
  // after the second quiesce rises, inside the round trip, and then issues a
  // request that stays open for 40 cycles.
  localparam int unsigned STALE_CYCLES = 2;
  localparam int unsigned OPEN_CYCLES = 40;

  task automatic test_stale_quiesced();
    int unsigned cycles;
    int unsigned released_at;
    int unsigned quiesced_at;
    int unsigned switched_at;
    int unsigned raised_at;
    epoch_t      epoch_before;
    start_test();
    split_two();
    reg_write(tile_reg(2, TREG_CTRL), 32'(1 << TCTRL_START));
    repeat (10) @(posedge clk);

    released_at = 0;
    quiesced_at = 0;
    switched_at = 0;
    raised_at   = 0;
    set_part(0, 1'b1, 3, 0, 16'h00FB);
    set_part(1, 1'b1, 3, 8, 16'hFF04);
    expect_affected = 16'h0004;
    epoch_before    = sys_if.epoch;
    reg_write(REG_COMMIT, 32'h1);
    while (tile_quiesce_now[2] !== 1'b1) @(posedge clk);
    while (tile_quiesce_now[2] !== 1'b0) @(posedge clk);
    released_at = cycle;
    tile_quiesced[2] = 1'b1;

    // Second move, back to partition 0, written as soon as the first ends
    while (dut.busy) @(posedge clk);
    if (sys_if.epoch == epoch_before) fail("first move did not switch");
    epoch_before = sys_if.epoch;
    reg_write(part_reg(0, PREG_MEMBERS), 32'h00FF);
    reg_write(part_reg(1, PREG_MEMBERS), 32'hFF00);
    fork
      commit(PRES_OK, cycles);
      begin
        while (tile_quiesce_now[2] !== 1'b1) @(posedge clk);
        raised_at = cycle;
        repeat (STALE_CYCLES) @(posedge clk);
        tile_quiesced[2] = 1'b0;
        hold_busy[2]     = 1'b1;
        repeat (OPEN_CYCLES) @(posedge clk);
        hold_busy[2] = 1'b0;
        while (!model_quiesced[2]) @(posedge clk);
        quiesced_at = cycle;
      end
      begin
        while (sys_if.epoch == epoch_before) @(posedge clk);
        switched_at = cycle;
      end
    join
    $display("stale quiesced: second quiesce %0d cycles after the release, switch %0d after it",
             raised_at - released_at, switched_at - raised_at);
    if (switched_at <= quiesced_at) begin
      fail($sformatf("switch at cycle %0d, new quiesced at %0d", switched_at, quiesced_at));
    end
    if (tile_cfg_now[2].part !== sys_if.part[0]) fail("tile 2 not back in partition 0");
    expect_affected = '0;
  endtask

  // Tile 1 is reset by many commits while tile 0 is left out, so the epoch
  // wraps past values tile 0 still reports; then tile 0 moves with its
  // acknowledge frozen
  localparam int unsigned WRAP_COMMITS = 300;
  localparam int unsigned FROZEN_CYCLES = 200;

  task automatic reset_tile_one(inout int unsigned wraps);
    int unsigned cycles;
    epoch_t      previous;
    previous = sys_if.epoch;
    set_tile(1, PWR_ON, 1'b0, 1'b1);
    commit(PRES_OK, cycles);
    if (sys_if.epoch == '0) fail("epoch went back to 0");
    if (sys_if.epoch < previous) begin
      wraps++;
      if (previous != 8'd255 || sys_if.epoch != 8'd1) begin
        fail($sformatf("epoch wrapped from %0d to %0d", previous, sys_if.epoch));
      end
    end else if (sys_if.epoch != previous + 1) begin
      fail($sformatf("epoch stepped from %0d to %0d", previous, sys_if.epoch));
    end
  endtask

  task automatic frozen_move(input logic [N_TILES-1:0] members_0,
                             input logic [N_TILES-1:0] members_1,
                             input logic [N_TILES-1:0] affected,
                             input epoch_t expected_epoch);
    int unsigned cycles;
    int unsigned done_before;
    epoch_t      previous;
    epoch_t      reported;
    reported = g_rx[0].tile_ack;
    previous = sys_if.epoch;
    freeze_tile_ack[0] = 1'b1;
    done_before = irq_done_count;
    set_part(0, 1'b1, 3, 0, members_0);
    set_part(1, 1'b1, 3, 8, members_1);
    expect_affected = affected;
    fork
      commit(PRES_OK, cycles, FROZEN_CYCLES + 2000);
      begin
        while (sys_if.epoch == previous) @(posedge clk);
        if (sys_if.epoch !== expected_epoch) begin
          fail($sformatf("move switched to epoch %0d, expected %0d, tile 0 reports %0d",
                         sys_if.epoch, expected_epoch, reported));
        end
        repeat (FROZEN_CYCLES) begin
          @(posedge clk);
          if (tile_quiesce_now[0] !== 1'b1 || irq_done_count != done_before) begin
            fail("tile 0 released on an acknowledge it never gave");
            break;
          end
        end
        freeze_tile_ack[0] = 1'b0;
      end
    join
    if (tile_cfg_now[0].epoch !== sys_if.epoch) fail("tile 0 not configured with the new epoch");
    expect_affected = 16'h0002;
  endtask

  task automatic test_epoch_wrap();
    int unsigned wraps;
    start_test();
    expect_affected = 16'h0002;
    wraps = 0;

    // Tile 0 keeps the reset acknowledge of 0 through the wrap
    for (int unsigned n = 0; n < WRAP_COMMITS; n++) reset_tile_one(wraps);
    if (wraps != 1) fail($sformatf("epoch wrapped %0d times in %0d commits", wraps, WRAP_COMMITS));
    if (g_rx[0].tile_ack !== '0) fail("tile 0 acknowledged a commit it was left out of");
    frozen_move(16'h00FE, 16'hFF01, '1, epoch_t'(WRAP_COMMITS % 255 + 1));

    // Tile 0 now reports a live epoch; wrap the counter back onto it
    while (sys_if.epoch != epoch_t'(g_rx[0].tile_ack - 1)) reset_tile_one(wraps);
    if (wraps != 2) fail($sformatf("epoch wrapped %0d times", wraps));
    frozen_move(16'h00FF, 16'hFF00, 16'h0003, epoch_t'(g_rx[0].tile_ack + 1));
    expect_affected = '0;
  endtask

  // A tile whose power acknowledge is high when the array leaves reset is
  // held in reset until the acknowledge falls
  task automatic test_pwr_ack_reset();
    logic [31:0] data;
    int unsigned held;
    ack_at_reset = 16'h0020;
    pwr_stuck    = 16'h0020;
    apply_reset(3);
    #1;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (tile_rst_now[t] !== (t == 5)) begin
        fail($sformatf("tile %0d reset %b after array reset", t, tile_rst_now[t]));
      end
      if (tile_iso_now[t] !== (t == 5)) begin
        fail($sformatf("tile %0d isolation %b after array reset", t, tile_iso_now[t]));
      end
    end
    wait_acked(100);
    repeat (50) @(posedge clk);
    if (tile_rst_now[5] !== 1'b1) fail("tile 5 left reset with its acknowledge high");
    if (tile_iso_now[5] !== 1'b1) fail("tile 5 left isolation with its acknowledge high");
    reg_read(tile_reg(5, TREG_STATUS), data);
    if (data[TSTAT_RESET] !== 1'b1) fail($sformatf("STATUS of the held tile %h", data));
    reg_write(tile_reg(5, TREG_CTRL), 32'(1 << TCTRL_START), 1'b1);
    if (tile_halt_now[5] !== 1'b1) fail("held tile not halted");
    reg_write(tile_reg(4, TREG_CTRL), 32'(1 << TCTRL_START));

    // The acknowledge falls: reset ends, halted, with the reset configuration
    pwr_stuck = '0;
    held = 0;
    while (tile_rst_now[5] && held < 100) begin
      @(posedge clk);
      #1;
      if (tile_iso_now[5] !== tile_rst_now[5]) fail("tile 5 isolation and reset end apart");
      held++;
    end
    if (tile_rst_now[5] !== 1'b0) fail("tile 5 still in reset after its acknowledge fell");
    if (tile_iso_now[5] !== 1'b0) fail("tile 5 still isolated after its reset ended");
    if (pwr_ack[5] !== 1'b0) fail("tile 5 left reset with its acknowledge high");
    repeat (10) @(posedge clk);
    check_pwr_ack_tile(5);
    reg_write(tile_reg(5, TREG_CTRL), 32'(1 << TCTRL_START));
    repeat (2) @(posedge clk);
    if (tile_halt_now[5] !== 1'b0) fail("START of tile 5 refused after its reset");

    // A later fall and rise of the acknowledge does not reset the tile again
    ack_at_reset = '0;
    force g_pwr[5].ack = 1'b1;
    repeat (5) @(posedge clk);
    #1;
    if (tile_rst_now[5] !== 1'b0) fail("tile 5 reset by an acknowledge that rose after reset");
    release g_pwr[5].ack;
    repeat (10) @(posedge clk);
  endtask

  task automatic check_pwr_ack_tile(int unsigned t);
    part_cfg_t entry;
    entry = expected_entry(0);
    if (tile_cfg_now[t].part !== entry || tile_cfg_now[t].epoch !== '0) begin
      fail("held tile configuration");
    end
    if (tile_halt_now[t] !== 1'b1) fail("held tile not halted after its reset");
    if (tile_clk_now[t] !== 1'b1 || tile_iso_now[t] !== 1'b0 || pwr_req[t] !== 1'b0) begin
      fail("held tile power controls");
    end
  endtask


  // ==========================================================================
  // Sequencer
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test)) test = "partctrl_reset_table";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle  = 0;
    errors = 0;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      start_count[t]   = 0;
      start_seen_pc[t] = '0;
    end

    case (test)
      "partctrl_reset_table":    test_reset_table();
      "partctrl_ack_wait":       test_ack_wait();
      "partctrl_tile_ctrl":      test_tile_ctrl();
      "partctrl_unmapped":       test_unmapped();
      "partctrl_reset_traffic":  test_reset_traffic();
      "partctrl_random_regs":    test_random_regs();
      "partctrl_part_regs":      test_part_regs();
      "partctrl_validate":       test_validate();
      "partctrl_move":           test_move();
      "partctrl_bank_swap":      test_bank_swap();
      "partctrl_drain_timeout":  test_drain_timeout();
      "partctrl_abort":          test_abort();
      "partctrl_commit_busy":    test_commit_busy();
      "partctrl_tile_reset":     test_tile_reset();
      "partctrl_power_cycle":    test_power_cycle();
      "partctrl_pwrup_timeout":  test_pwrup_timeout();
      "partctrl_gate_timeout":   test_gate_timeout();
      "partctrl_abort_gated":    test_abort_gated();
      "partctrl_stale_quiesced": test_stale_quiesced();
      "partctrl_epoch_wrap":     test_epoch_wrap();
      "partctrl_pwr_ack_reset":  test_pwr_ack_reset();
      default:                   $fatal(1, "unknown test %s", test);
    endcase

    repeat (10) @(posedge clk);
    if (errors != 0) begin
      $fatal(1, "%0d check(s) failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
