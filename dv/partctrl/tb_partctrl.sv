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
  logic        [N_TILES-1:0] hold_bank_ack = '0;
  logic                      hold_sys_ack = 1'b0;
  logic                      hold_sync_ack = 1'b0;
  logic        [N_TILES-1:0] tile_quiesced = '0;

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

    always @(posedge clk) begin
      if (!rst_n) begin
        tile_cfg_q <= '0;
        bank_cfg_q <= '0;
        tile_ack   <= '0;
        bank_ack   <= '0;
        tile_delay <= 0;
        bank_delay <= 0;
        stopped    <= 1'b0;
        stop_delay <= 0;
      end else begin
        tile_cfg_q <= tile_if[t].cfg;
        bank_cfg_q <= bank_if[t].cfg;

        if (tile_cfg_q.epoch != tile_ack && !hold_tile_ack[t]) begin
          if (tile_delay == 0) begin
            tile_delay <= 1 + $urandom_range(0, 7);
          end else if (tile_delay == 1) begin
            tile_ack   <= tile_cfg_q.epoch;
            tile_delay <= 0;
          end else begin
            tile_delay <= tile_delay - 1;
          end
        end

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

    assign tile_if[t].ack_epoch = hold_tile_ack[t] ? STALE_ACK : tile_ack;
    assign tile_if[t].quiesced  = tile_quiesced[t];
    assign tile_if[t].stopped   = stopped;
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
  assign sys_if.dma_idle   = '1;
  assign sys_if.dma_part   = '0;
  assign sync_if.ack_epoch = hold_sync_ack ? STALE_ACK : sync_ack;
  assign pwr_ack           = pwr_req;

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
    for (int unsigned addr = 'h2000; addr < 'h3000; addr += 'h100 + 4 * $urandom_range(0, 3)) begin
      reg_read(REG_AW'(addr), data, 1'b1);
      reg_write(REG_AW'(addr), $urandom(), 1'b1);
    end
    reg_read(16'h0FFC, data, 1'b1);
    reg_read(16'h3000, data, 1'b1);

    // More than one action bit is refused and changes nothing
    reg_write(tile_reg(1, TREG_CTRL), 32'((1 << TCTRL_START) | (1 << TCTRL_HALT)), 1'b1);
    reg_write(tile_reg(1, TREG_CTRL), 32'((1 << TCTRL_RESUME) | (1 << TCTRL_HALT)), 1'b1);
    reg_write(tile_reg(1, TREG_CTRL), 32'((1 << TCTRL_START) | (1 << TCTRL_RESUME)), 1'b1);
    if (tile_halt_now[1] !== 1'b1 || start_count[1] != 0) fail("refused CTRL write had effect");

    // RESUME before the first START has no effect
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
          reg_read(REG_AW'(16'h2000 + 4 * $urandom_range(0, 1023)), data, 1'b1);
        end
      endcase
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
      "partctrl_reset_table":   test_reset_table();
      "partctrl_ack_wait":      test_ack_wait();
      "partctrl_tile_ctrl":     test_tile_ctrl();
      "partctrl_unmapped":      test_unmapped();
      "partctrl_reset_traffic": test_reset_traffic();
      "partctrl_random_regs":   test_random_regs();
      default:                  $fatal(1, "unknown test %s", test);
    endcase

    repeat (10) @(posedge clk);
    if (errors != 0) begin
      $fatal(1, "%0d check(s) failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
