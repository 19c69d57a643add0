// ============================================================================
// tb_array.sv : Array testbench with AXI, host and power models
// ============================================================================

module tb_array
  import jv_pkg::*;
#(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4
);

  localparam int unsigned N_TILES      = MESH_COLS * MESH_ROWS;
  localparam time         CLK_PERIOD   = 2.5ns;
  localparam logic [31:0] TILE_ADDR_DRAM = 32'h8000_0000;
  localparam logic [39:0] HOST_ARGS_AXI  = 40'h0_0FFF_E000;
  localparam int unsigned FAR_BANK_ADDR  = 32'h1000_03C0;
  localparam int unsigned LATENCY_TARGET = 40;
  localparam int unsigned LATENCY_BUDGET = 38;

  // ==========================================================================
  // Clock, reset and the reset model
  // ==========================================================================
  logic clk;
  logic rst_ni;
  logic [2:0] rst_pipe;
  logic       rst_eff;
  longint unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // The array's synchronizer takes two flops. At a clock edge the logic
  // behind the ports is in reset while the second stage of this pipeline,
  // as sampled at that edge, is low.
  always @(posedge clk) begin
    rst_pipe <= {rst_pipe[1:0], rst_ni};
    cycle    <= cycle + 1;
  end

  assign rst_eff = rst_pipe[1];

  // ==========================================================================
  // Ports
  // ==========================================================================
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [    AXI_AW-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [    AXI_DW-1:0] m_axi_wdata;
  logic [  AXI_DW/8-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [    AXI_AW-1:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [    AXI_DW-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [   AXIL_AW-1:0] s_axil_awaddr;
  logic [           2:0] s_axil_awprot;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [   AXIL_DW-1:0] s_axil_wdata;
  logic [           3:0] s_axil_wstrb;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [   AXIL_AW-1:0] s_axil_araddr;
  logic [           2:0] s_axil_arprot;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;
  logic [   AXIL_DW-1:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic [   N_TILES-1:0] tile_pwr_req_o;
  logic [   N_TILES-1:0] tile_pwr_ack_i;
  logic                  irq_o;

  // ==========================================================================
  // Array
  // ==========================================================================
  jv_array #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .tile_pwr_req_o(tile_pwr_req_o),
      .tile_pwr_ack_i(tile_pwr_ack_i),
      .irq_o         (irq_o)
  );

  // ==========================================================================
  // Bus and power models
  // ==========================================================================
  tb_axi_dram u_dram (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .check_en(rst_eff),
      .awvalid (m_axi_awvalid),
      .awready (m_axi_awready),
      .awid    (m_axi_awid),
      .awaddr  (m_axi_awaddr),
      .awlen   (m_axi_awlen),
      .awsize  (m_axi_awsize),
      .awburst (m_axi_awburst),
      .awcache (m_axi_awcache),
      .awprot  (m_axi_awprot),
      .wvalid  (m_axi_wvalid),
      .wready  (m_axi_wready),
      .wdata   (m_axi_wdata),
      .wstrb   (m_axi_wstrb),
      .wlast   (m_axi_wlast),
      .bvalid  (m_axi_bvalid),
      .bready  (m_axi_bready),
      .bid     (m_axi_bid),
      .bresp   (m_axi_bresp),
      .arvalid (m_axi_arvalid),
      .arready (m_axi_arready),
      .arid    (m_axi_arid),
      .araddr  (m_axi_araddr),
      .arlen   (m_axi_arlen),
      .arsize  (m_axi_arsize),
      .arburst (m_axi_arburst),
      .arcache (m_axi_arcache),
      .arprot  (m_axi_arprot),
      .rvalid  (m_axi_rvalid),
      .rready  (m_axi_rready),
      .rid     (m_axi_rid),
      .rdata   (m_axi_rdata),
      .rresp   (m_axi_rresp),
      .rlast   (m_axi_rlast)
  );

  tb_axil_host u_host (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .check_en(rst_eff),
      .awvalid (s_axil_awvalid),
      .awready (s_axil_awready),
      .awaddr  (s_axil_awaddr),
      .awprot  (s_axil_awprot),
      .wvalid  (s_axil_wvalid),
      .wready  (s_axil_wready),
      .wdata   (s_axil_wdata),
      .wstrb   (s_axil_wstrb),
      .bvalid  (s_axil_bvalid),
      .bready  (s_axil_bready),
      .bresp   (s_axil_bresp),
      .arvalid (s_axil_arvalid),
      .arready (s_axil_arready),
      .araddr  (s_axil_araddr),
      .arprot  (s_axil_arprot),
      .rvalid  (s_axil_rvalid),
      .rready  (s_axil_rready),
      .rdata   (s_axil_rdata),
      .rresp   (s_axil_rresp)
  );

  tb_pwr_switch #(
      .N_TILES(N_TILES)
  ) u_pwr (
      .clk   (clk),
      .rst_ni(rst_ni),
      .req   (tile_pwr_req_o),
      .ack   (tile_pwr_ack_i)
  );

  // ==========================================================================
  // Reference model and fetch latency of tile 0
  // ==========================================================================
  jv_ref_array_hook #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) u_ref (
      .clk_i (clk),
      .rst_ni(rst_ni)
  );

  tb_fetch_latency u_latency (
      .clk      (clk),
      .rst_ni   (rst_eff),
      .target   (FAR_BANK_ADDR),
      .req_valid(dut.g_node[0].u_node.u_tile.icache_mem.req_valid),
      .req_ready(dut.g_node[0].u_node.u_tile.icache_mem.req_ready),
      .req_addr (dut.g_node[0].u_node.u_tile.icache_mem.req_addr),
      .rsp_valid(dut.g_node[0].u_node.u_tile.icache_mem.rsp_valid),
      .rsp_ready(dut.g_node[0].u_node.u_tile.icache_mem.rsp_ready),
      .rsp_last (dut.g_node[0].u_node.u_tile.icache_mem.rsp_last)
  );

  // ==========================================================================
  // Instruction-cache refills of tile 0, by line
  // ==========================================================================
  int unsigned refills[logic [31:0]];

  always @(posedge clk) begin
    if (rst_eff && dut.g_node[0].u_node.u_tile.icache_mem.req_valid
        && dut.g_node[0].u_node.u_tile.icache_mem.req_ready) begin
      logic [31:0] line;
      line = {dut.g_node[0].u_node.u_tile.icache_mem.req_addr[31:6], 6'd0};
      if (refills.exists(line)) refills[line]++;
      else refills[line] = 1;
    end
  end

  function automatic int unsigned refills_of(logic [31:0] line);
    return refills.exists(line) ? refills[line] : 0;
  endfunction

  // ==========================================================================
  // Outputs in reset, checked every cycle
  // ==========================================================================
  int unsigned reset_violations;
  int unsigned reset_cycles_checked;

  initial begin
    reset_violations     = 0;
    reset_cycles_checked = 0;
  end

  always @(posedge clk) begin
    if (!rst_eff && cycle >= 4) begin
      reset_cycles_checked++;
      if (s_axil_awready || s_axil_wready || s_axil_arready || m_axi_rready || m_axi_bready) begin
        reset_violations++;
        $error("READY high in reset: axil aw %0b w %0b ar %0b, axi r %0b b %0b",
               s_axil_awready, s_axil_wready, s_axil_arready, m_axi_rready, m_axi_bready);
      end
      if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || s_axil_bvalid || s_axil_rvalid) begin
        reset_violations++;
        $error("VALID high in reset: axi aw %0b w %0b ar %0b, axil b %0b r %0b",
               m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, s_axil_bvalid, s_axil_rvalid);
      end
      if (irq_o || tile_pwr_req_o != '0) begin
        reset_violations++;
        $error("irq_o %0b or tile_pwr_req_o %h high in reset", irq_o, tile_pwr_req_o);
      end
    end
  end

  // ==========================================================================
  // Host valids at the first edge out of array reset
  // ==========================================================================
  bit   rst_eff_q = 1'b0;
  logic first_arvalid;
  logic first_awvalid;
  logic first_wvalid;

  always @(posedge clk) begin
    if (rst_eff && !rst_eff_q) begin
      first_arvalid = s_axil_arvalid;
      first_awvalid = s_axil_awvalid;
      first_wvalid  = s_axil_wvalid;
    end
    rst_eff_q = rst_eff;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  longint unsigned max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    wait (cycle >= max_cycles);
    $fatal(1, "watchdog: %0d cycles", max_cycles);
  end

  // ==========================================================================
  // Test settings
  // ==========================================================================
  string           test_name;
  string           program_name;
  string           build_dir;
  string           trace_dir;
  logic [63:0]     tile_mask;
  bit              compare;
  int unsigned     seed;
  int unsigned     failures;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "main_path";
    if (!$value$plusargs("program=%s", program_name)) program_name = test_name;
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = "build/top";
    if (!$value$plusargs("trace_dir=%s", trace_dir)) trace_dir = "";
    if (!$value$plusargs("tiles=%h", tile_mask)) tile_mask = '1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tile_mask = tile_mask & ((64'd1 << N_TILES) - 1);
    compare   = $test$plusargs("compare");
    failures  = 0;
    void'($urandom(seed));
  end

  function automatic void fail(string msg);
    failures++;
    $error("%s", msg);
  endfunction

  function automatic string hex_file(string name);
    return $sformatf("%s/programs/%s/%s.hex", build_dir, name, name);
  endfunction

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic apply_reset(int unsigned cycles);
    rst_ni <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Address ranges that answer an AXI error, from +axi_err=<lo>:<hi>, and
  // ranges whose first read alone fails, from +axi_err_once=<lo>:<hi>
  task automatic error_ranges_from_plusargs();
    string spec;
    logic [39:0] lo, hi;
    if ($value$plusargs("axi_err=%s", spec)) begin
      if ($sscanf(spec, "%h:%h", lo, hi) != 2) $fatal(1, "bad +axi_err=%s", spec);
      u_dram.add_error_range(lo, hi, AXI_SLVERR);
      $display("tb: AXI addresses %h to %h answer SLVERR", lo, hi);
    end
    if ($value$plusargs("axi_err_once=%s", spec)) begin
      if ($sscanf(spec, "%h:%h", lo, hi) != 2) $fatal(1, "bad +axi_err_once=%s", spec);
      u_dram.add_error_range(lo, hi, AXI_SLVERR, 1'b1);
      $display("tb: AXI addresses %h to %h answer SLVERR to their first read", lo, hi);
    end
  endtask

  task automatic start_tile(int tile, logic [63:0] pc);
    logic [REG_AW-1:0] base;
    base = REG_TILE_BASE + REG_AW'(tile * TILE_REG_STRIDE);
    u_host.write_ok(base + REG_AW'(TREG_START_LO), pc[31:0]);
    u_host.write_ok(base + REG_AW'(TREG_START_HI), pc[63:32]);
    u_host.write_ok(base + REG_AW'(TREG_CTRL), 32'(1 << TCTRL_START));
  endtask

  task automatic load_program(string name);
    u_dram.load_hex(hex_file(name));
    u_dram.clear_tohost();
    u_dram.poke64(HOST_ARGS_AXI, 64'($countones(tile_mask)));
    u_dram.poke64(HOST_ARGS_AXI + 8, tile_mask);
  endtask

  task automatic start_tiles();
    for (int t = 0; t < N_TILES; t++) begin
      if (tile_mask[t]) start_tile(t, 64'(TILE_ADDR_DRAM));
    end
  endtask

  // Every started hart reports through its tohost word
  task automatic wait_tohost();
    bit done;
    do begin
      repeat (64) @(posedge clk);
      done = 1'b1;
      for (int t = 0; t < N_TILES; t++) begin
        if (tile_mask[t] && !u_dram.tohost_seen[t]) done = 1'b0;
      end
    end while (!done);
    for (int t = 0; t < N_TILES; t++) begin
      if (tile_mask[t]) begin
        if (u_dram.tohost[t] == 64'd1) begin
          $display("tb: hart %0d passed", t);
        end else begin
          fail($sformatf("hart %0d reports failure code 0x%0h", t, u_dram.tohost[t] >> 1));
        end
      end
    end
  endtask

  // Figures a program measured, each as numerator and denominator
  localparam logic [39:0] FIGURES_AXI = HOST_ARGS_AXI + 40'h200;

  task automatic print_figures();
    logic [63:0] count, value, scale;
    count = u_dram.peek64(FIGURES_AXI);
    if (count > 8) begin
      fail($sformatf("figure count %0d out of range", count));
      return;
    end
    for (int i = 0; i < int'(count); i++) begin
      value = u_dram.peek64(FIGURES_AXI + 40'(8 + 16 * i));
      scale = u_dram.peek64(FIGURES_AXI + 40'(16 + 16 * i));
      if (scale == 0) fail($sformatf("figure %0d has no scale", i));
      else $display("tb: figure %0d of %s: %0d / %0d = %0.1f%%", i, program_name, value, scale,
                    100.0 * real'(value) / real'(scale));
    end
  endtask

  // Trace comparison runs after the simulation, when every trace is closed
  task automatic request_compare();
    if (!compare) return;
    if (trace_dir == "") fail("+compare given without +trace_dir");
    for (int t = 0; t < N_TILES; t++) begin
      if (tile_mask[t]) begin
        $display("TRACE_COMPARE %s/programs/%s/spike_hart%0d.log %s/rtl_hart%0d.log", build_dir,
                 program_name, t, trace_dir, t);
      end
    end
  endtask

  task automatic finish_test();
    repeat (200) @(posedge clk);
    jv_ref_pkg::jv_ref_model::get().final_check();
    if (u_dram.n_violations != 0) fail($sformatf("%0d AXI4 rule violations", u_dram.n_violations));
    if (u_host.n_violations != 0) fail($sformatf("%0d AXI4-Lite violations", u_host.n_violations));
    if (reset_violations != 0) fail($sformatf("%0d reset output violations", reset_violations));
    if (reset_cycles_checked == 0) fail("reset outputs never checked");
    $display("tb: %0d AXI reads, %0d AXI writes, %0d error responses, %0d cycles", u_dram.n_reads,
             u_dram.n_writes, u_dram.n_errors, cycle);
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d failures", failures);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_program();
    load_program(program_name);
    error_ranges_from_plusargs();
    start_tiles();
    wait_tohost();
    if ($test$plusargs("axi_err_once") && u_dram.once_ranges_spent() == 0) begin
      fail("no read reached the range of +axi_err_once");
    end
    print_figures();
    request_compare();
  endtask

  task automatic test_latency_far_bank();
    test_program();
    if (u_latency.first_latency < 0) begin
      fail($sformatf("no fetch of the line at %h seen on tile 0", FAR_BANK_ADDR));
    end else begin
      $display("tb: fetch latency from bank 15 = %0d cycles (budget %0d, target %0d)",
               u_latency.first_latency, LATENCY_BUDGET, LATENCY_TARGET);
      if (u_latency.first_latency > LATENCY_TARGET) begin
        fail($sformatf("far-bank latency %0d above the %0d-cycle target",
                       u_latency.first_latency, LATENCY_TARGET));
      end
    end
  endtask

  task automatic test_axil_regs();
    logic [31:0] data;
    logic [1:0]  resp;
    logic [31:0] config_value;
    config_value = {16'd0, 4'd4, 4'(n_partitions(N_TILES)), 4'(MESH_ROWS), 4'(MESH_COLS)};
    u_host.read_ok(REG_ID, data);
    if (data != JV_ID_VALUE) fail($sformatf("ID reads %h", data));
    u_host.read_ok(REG_CONFIG, data);
    if (data != config_value) fail($sformatf("CONFIG reads %h, expected %h", data, config_value));
    u_host.read_ok(REG_IRQ_STATUS, data);
    if (data != 0) fail($sformatf("IRQ_STATUS reads %h after reset", data));
    u_host.read_ok(REG_IRQ_ENABLE, data);
    if (data != 0) fail($sformatf("IRQ_ENABLE reads %h after reset", data));
    u_host.write_ok(REG_IRQ_ENABLE, 32'h3);
    u_host.read_ok(REG_IRQ_ENABLE, data);
    if (data[1:0] != 2'b11) fail($sformatf("IRQ_ENABLE reads %h after writing 3", data));
    u_host.write_ok(REG_IRQ_ENABLE, 32'h0);

    // Tile blocks
    for (int t = 0; t < N_TILES; t++) begin
      logic [REG_AW-1:0] base;
      base = REG_TILE_BASE + REG_AW'(t * TILE_REG_STRIDE);
      u_host.read_ok(base + REG_AW'(TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("tile %0d STATUS reads %h after reset", t, data));
      u_host.write_ok(base + REG_AW'(TREG_START_LO), 32'h8000_0040 + 32'(t));
      u_host.write_ok(base + REG_AW'(TREG_START_HI), 32'(t));
      u_host.read_ok(base + REG_AW'(TREG_START_LO), data);
      if (data != 32'h8000_0040 + 32'(t)) fail($sformatf("tile %0d START_LO reads %h", t, data));
      u_host.read_ok(base + REG_AW'(TREG_START_HI), data);
      if (data != 32'(t)) fail($sformatf("tile %0d START_HI reads %h", t, data));
      u_host.read_ok(base + REG_AW'(TREG_CTRL), data);
      if (data != 0) fail($sformatf("tile %0d CTRL reads %h", t, data));
      u_host.read(base + 16'h10, data, resp);
      if (resp != AXI_SLVERR || data != 0) fail($sformatf("tile %0d offset 0x10: %0d %h", t, resp,
                                                          data));
    end

    // Unmapped and not built
    check_slverr(16'h0008);
    check_slverr(16'h0018);
    check_slverr(REG_TILE_BASE + 16'(N_TILES * TILE_REG_STRIDE));
    check_slverr(REG_DMA_BASE + 16'h001C);
    check_slverr(REG_DMA_BASE + 16'h0104);
    check_slverr(REG_MBOX_BASE + 16'h10);
    check_slverr(REG_MBOX_BASE + 16'h100 + 16'(32 * n_partitions(N_TILES)));
    check_slverr(16'h8000);
    check_slverr(16'hFFFC);

    // Two action bits at once answer SLVERR
    u_host.write(REG_TILE_BASE + REG_AW'(TREG_CTRL), 32'h3, resp);
    if (resp != AXI_SLVERR) fail($sformatf("CTRL write of 3 answered %0d", resp));

    // ID is read only
    u_host.write(REG_ID, 32'h0, resp);
    if (resp != AXI_OKAY) fail($sformatf("write to ID answered %0d", resp));
    u_host.read_ok(REG_ID, data);
    if (data != JV_ID_VALUE) fail($sformatf("ID reads %h after a write", data));
  endtask

  task automatic check_slverr(logic [REG_AW-1:0] addr);
    logic [31:0] data;
    logic [1:0]  resp;
    u_host.read(addr, data, resp);
    if (resp != AXI_SLVERR || data != 0) fail($sformatf("read of %h: resp %0d data %h", addr,
                                                        resp, data));
    u_host.write(addr, 32'hFFFF_FFFF, resp);
    if (resp != AXI_SLVERR) fail($sformatf("write to %h: resp %0d", addr, resp));
  endtask

  // Array reset with tiles running and AXI traffic in flight, then accesses
  // in the first cycle after the reset ends
  task automatic test_reset_array();
    logic [31:0] data;
    logic [1:0]  resp;
    int unsigned reads_before;
    int unsigned waited;
    longint unsigned fetch_cycle;

    load_program(program_name);
    start_tiles();
    repeat (500 + $urandom_range(1500)) @(posedge clk);
    waited = 0;
    while (u_dram.ar_q.size() + u_dram.wr_out.size() + int'(u_dram.r_busy) == 0) begin
      @(posedge clk);
      if (++waited > 20000) begin
        fail("no AXI traffic in flight to reset into");
        break;
      end
    end
    $display("tb: array reset at cycle %0d with %0d reads and %0d writes outstanding", cycle,
             u_dram.ar_q.size() + int'(u_dram.r_busy), u_dram.wr_out.size());

    rst_ni <= 1'b0;
    repeat (4 + $urandom_range(8)) @(posedge clk);
    if (rst_eff) fail("reset model did not enter reset");
    rst_ni <= 1'b1;

    // rst_ni is sampled high at the next edge; the synchronizer releases
    // after one more, so the read below is first sampled by released flops
    @(posedge clk);
    @(posedge clk);
    load_program(program_name);
    tile_mask = 64'd1;
    u_host.read(REG_ID, data, resp);
    if (resp != AXI_OKAY || data != JV_ID_VALUE) begin
      fail($sformatf("ID read after reset: resp %0d data %h", resp, data));
    end
    reads_before = u_dram.n_reads;
    start_tile(0, 64'(TILE_ADDR_DRAM));
    fetch_cycle = cycle;
    while (u_dram.n_reads == reads_before) begin
      @(posedge clk);
      if (cycle - fetch_cycle > 2000) begin
        fail("no fetch within 2000 cycles of the tile start");
        break;
      end
    end
    $display("tb: first fetch %0d cycles after the start write", cycle - fetch_cycle);
    wait_tohost();
  endtask

  // Refill counts of the lines in isa_icache, under LRU over two ways
  task automatic test_isa_icache();
    logic [31:0] lines    [5] = '{32'h8000_3900 & ~32'h3F, 32'h8000_5900 & ~32'h3F,
                                  32'h8000_7900 & ~32'h3F, 32'h1000_0800, 32'h8008_0000};
    int unsigned expected [5] = '{4, 4, 4, 2, 2};
    test_program();
    foreach (lines[i]) begin
      if (refills_of(lines[i]) != expected[i]) begin
        fail($sformatf("line %h refilled %0d times, expected %0d", lines[i],
                       refills_of(lines[i]), expected[i]));
      end
    end
  endtask

  // ==========================================================================
  // Tile control through the host registers
  // ==========================================================================
  localparam logic [39:0] CTRL_WORDS_AXI = HOST_ARGS_AXI + 40'h100;

  logic [1:0] resp_scratch;

  function automatic logic [REG_AW-1:0] tile_reg(int tile, logic [4:0] offset);
    return REG_TILE_BASE + REG_AW'(tile * TILE_REG_STRIDE) + REG_AW'(offset);
  endfunction

  function automatic logic [63:0] ctrl_word(int index);
    return u_dram.peek64(CTRL_WORDS_AXI + 40'(8 * index));
  endfunction

  task automatic tile_action(int tile, int action, logic [1:0] want, string what);
    logic [1:0] resp;
    u_host.write(tile_reg(tile, TREG_CTRL), 32'(1 << action), resp);
    if (resp != want) fail($sformatf("%s on tile %0d answered %0d, expected %0d", what, tile,
                                     resp, want));
  endtask

  task automatic expect_status(int tile, logic [31:0] want, string when);
    logic [31:0] data;
    u_host.read_ok(tile_reg(tile, TREG_STATUS), data);
    if (data != want) fail($sformatf("tile %0d STATUS %h %s, expected %h", tile, data, when,
                                     want));
  endtask

  // Polls STATUS until every bit of mask is set; fails after limit cycles
  task automatic wait_status(int tile, logic [31:0] mask, int unsigned limit, string what);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    do begin
      u_host.read_ok(tile_reg(tile, TREG_STATUS), data);
      if ((data & mask) == mask) return;
    end while (cycle - start < limit);
    fail($sformatf("tile %0d: %s not seen within %0d cycles (STATUS %h)", tile, what, limit,
                   data));
  endtask

  // Waits until a DRAM word exceeds a value; fails after limit cycles
  task automatic wait_word_above(int index, logic [63:0] value, int unsigned limit, string what);
    longint unsigned start;
    start = cycle;
    while (ctrl_word(index) <= value) begin
      repeat (16) @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: word %0d stays at %0d for %0d cycles", what, index,
                       ctrl_word(index), limit));
        return;
      end
    end
  endtask

  task automatic test_tile_ctrl();
    localparam int W_ENTRIES = 0;
    localparam int W_COUNT   = 1;
    localparam int W_ALT_PC  = 2;
    localparam int W_ALT     = 3;
    localparam logic [31:0] HALTED_QUIESCED = 32'h3;
    logic [63:0] count;
    logic [63:0] alt_pc;
    int unsigned reads_before;
    int          other;

    load_program(program_name);
    other = N_TILES - 1;

    // RESUME before any START changes nothing
    expect_status(0, HALTED_QUIESCED, "after reset");
    reads_before = u_dram.n_reads;
    tile_action(0, TCTRL_RESUME, AXI_OKAY, "RESUME before START");
    repeat (300) @(posedge clk);
    expect_status(0, HALTED_QUIESCED, "after RESUME of a tile never started");
    if (u_dram.n_reads != reads_before) fail("RESUME of a tile never started fetched code");

    // START, then the loop runs
    start_tile(0, 64'(TILE_ADDR_DRAM));
    wait_word_above(W_COUNT, 10, 50000, "START");
    expect_status(0, 32'h0, "while running");
    expect_status(other, HALTED_QUIESCED, "of an idle tile");

    // START of a running tile is refused
    tile_action(0, TCTRL_START, AXI_SLVERR, "START while running");

    // HALT stops the loop at an instruction boundary and drains the tile
    tile_action(0, TCTRL_HALT, AXI_OKAY, "HALT");
    wait_status(0, 32'h1, 4000, "HALTED after HALT");
    wait_status(0, 32'h2, 4000, "QUIESCED after HALT");
    count = ctrl_word(W_COUNT);
    repeat (3000) @(posedge clk);
    if (ctrl_word(W_COUNT) != count) fail($sformatf("count moves from %0d to %0d while halted",
                                                   count, ctrl_word(W_COUNT)));
    tile_action(0, TCTRL_HALT, AXI_OKAY, "HALT of a halted tile");
    expect_status(0, HALTED_QUIESCED, "after a second HALT");

    // Two actions at once are refused and do nothing
    u_host.write(tile_reg(0, TREG_CTRL), 32'h5, resp_scratch);
    if (resp_scratch != AXI_SLVERR) fail($sformatf("START|RESUME answered %0d", resp_scratch));
    repeat (300) @(posedge clk);
    if (ctrl_word(W_COUNT) != count) fail("START|RESUME restarted the tile");

    // RESUME continues where the loop stopped
    tile_action(0, TCTRL_RESUME, AXI_OKAY, "RESUME");
    wait_word_above(W_COUNT, count, 50000, "RESUME");
    expect_status(0, 32'h0, "after RESUME");
    tile_action(0, TCTRL_RESUME, AXI_OKAY, "RESUME of a running tile");
    if (ctrl_word(W_ENTRIES) != 1) fail($sformatf("main entered %0d times", ctrl_word(W_ENTRIES)));

    // START at another address
    tile_action(0, TCTRL_HALT, AXI_OKAY, "HALT before the second START");
    wait_status(0, 32'h3, 4000, "HALTED and QUIESCED before the second START");
    alt_pc = ctrl_word(W_ALT_PC);
    $display("tb: second START at %h", alt_pc);
    start_tile(0, alt_pc);
    wait_tohost();
    if (ctrl_word(W_ALT) != 64'hA17) fail($sformatf("alternate entry mark %h", ctrl_word(W_ALT)));
    if (ctrl_word(W_ENTRIES) != 1) fail($sformatf("main entered %0d times", ctrl_word(W_ENTRIES)));
    expect_status(other, HALTED_QUIESCED, "of an idle tile at the end");
  endtask

  // ==========================================================================
  // Reset of one tile by a commit while the others run
  // ==========================================================================
  localparam int          VICTIM          = 1;
  localparam logic [REG_AW-1:0] PART_TILE_CFG   = 16'h2400;
  localparam logic [REG_AW-1:0] PART_COMMIT     = 16'h2800;
  localparam logic [REG_AW-1:0] PART_STATUS     = 16'h2804;
  localparam logic [REG_AW-1:0] PART_SHADOW_LOAD = 16'h2810;
  localparam int unsigned TILE_CFG_HALT   = 4;
  localparam int unsigned TILE_CFG_RESET  = 8;

  task automatic part_write(logic [REG_AW-1:0] addr, logic [31:0] data, output bit ok);
    logic [1:0] resp;
    u_host.write(addr, data, resp);
    ok = resp == AXI_OKAY;
    if (!ok) fail($sformatf("partition register %h write answered %0d", addr, resp));
  endtask

  task automatic test_tile_reset();
    localparam int W_ENTRIES  = 0;
    localparam int W_TCM_KEPT = 1;
    localparam int W_COUNT    = 2;
    logic [31:0] data;
    logic [63:0] count;
    longint unsigned start;
    bit ok;

    if (!tile_mask[VICTIM]) $fatal(1, "tile_reset needs tile %0d in +tiles", VICTIM);
    load_program(program_name);
    start_tiles();
    wait_word_above(W_COUNT, 20, 100000, "victim loop");
    if (ctrl_word(W_TCM_KEPT) != 0) fail("victim finds its TCM mark before writing it");

    // Commit with a reset request for the victim, the table otherwise unchanged
    $display("tb: tile %0d reset requested at cycle %0d", VICTIM, cycle);
    part_write(PART_SHADOW_LOAD, 32'h1, ok);
    if (ok) part_write(PART_TILE_CFG + REG_AW'(4 * VICTIM),
                       32'((1 << TILE_CFG_RESET) | (1 << TILE_CFG_HALT)), ok);
    if (ok) part_write(PART_COMMIT, 32'h1, ok);
    if (ok) begin
      start = cycle;
      do begin
        u_host.read_ok(PART_STATUS, data);
      end while (data[0] && cycle - start < 20000);
      if (data[0]) fail("commit still busy after 20000 cycles");
      if (data[6:4] != 3'd0) fail($sformatf("commit result %0d", data[6:4]));
      expect_status(VICTIM, 32'h3, "after its reset");
      count = ctrl_word(W_COUNT);
      repeat (2000) @(posedge clk);
      if (ctrl_word(W_COUNT) != count) fail("victim still counts after its reset");
    end

    // The others finish their checks
    tile_mask[VICTIM] = 1'b0;
    wait_tohost();

    // The victim starts again with its TCM kept
    if (ok) begin
      start_tile(VICTIM, 64'(TILE_ADDR_DRAM));
      wait_word_above(W_ENTRIES, 1, 100000, "victim restart");
      if (ctrl_word(W_ENTRIES) != 2) fail($sformatf("victim entered main %0d times",
                                                   ctrl_word(W_ENTRIES)));
      if (ctrl_word(W_TCM_KEPT) != 1) fail("victim TCM not kept over its reset");
      count = ctrl_word(W_COUNT);
      wait_word_above(W_COUNT, count + 20, 100000, "victim loop after the restart");

      // Halted and drained, so that no access is open at the end
      tile_action(VICTIM, TCTRL_HALT, AXI_OKAY, "HALT of the victim");
      wait_status(VICTIM, 32'h3, 4000, "HALTED and QUIESCED at the end");
    end
    if (u_dram.tohost_seen[VICTIM]) begin
      fail($sformatf("victim exits with code 0x%0h", u_dram.tohost[VICTIM] >> 1));
    end
  endtask

  // ==========================================================================
  // Reset of a tile in the middle of a vector program
  // ==========================================================================
  // The program runs again from the start after the reset and must reach its
  // end. The vector trace monitor has to restart its ids with the tile.
  localparam int VEC_RESET_TILE  = 0;
  localparam int VEC_RESET_AFTER = 40000;

  task automatic test_top_vec_tile_reset();
    logic [31:0] data;
    longint unsigned start;
    bit ok;

    load_program(program_name);
    start_tiles();
    repeat (VEC_RESET_AFTER) @(posedge clk);
    if (u_dram.tohost_seen[VEC_RESET_TILE]) begin
      fail("program ended before the reset");
      return;
    end

    $display("tb: tile %0d reset requested at cycle %0d", VEC_RESET_TILE, cycle);
    part_write(PART_SHADOW_LOAD, 32'h1, ok);
    if (ok) part_write(PART_TILE_CFG + REG_AW'(4 * VEC_RESET_TILE),
                       32'((1 << TILE_CFG_RESET) | (1 << TILE_CFG_HALT)), ok);
    if (ok) part_write(PART_COMMIT, 32'h1, ok);
    if (!ok) return;
    start = cycle;
    do begin
      u_host.read_ok(PART_STATUS, data);
    end while (data[0] && cycle - start < 20000);
    if (data[0]) begin
      fail("commit still busy after 20000 cycles");
      return;
    end
    if (data[6:4] != 3'd0) fail($sformatf("commit result %0d", data[6:4]));
    expect_status(VEC_RESET_TILE, 32'h3, "after its reset");

    u_dram.clear_tohost();
    start_tile(VEC_RESET_TILE, 64'(TILE_ADDR_DRAM));
    wait_tohost();
  endtask

  // ==========================================================================
  // Partition registers and roles of the reconfiguration program
  // ==========================================================================
  localparam logic [39:0] ROLE_AXI     = HOST_ARGS_AXI + 40'h400;
  localparam int          R_MODE       = 0;
  localparam int          R_STOP       = 1;
  localparam int          R_PROGRESS   = 2;
  localparam int          R_PARAM      = 3;
  localparam int          R_RESULT     = 4;
  localparam int          R_COUNT      = 5;
  localparam int          R_DELAY      = 6;
  localparam int          R_FLAGS      = 7;

  localparam int          MODE_IDLE    = 0;
  localparam int          MODE_CHECKED = 1;
  localparam int          MODE_FREE    = 2;
  localparam int          MODE_BARRIER = 3;
  localparam int          MODE_SEND    = 4;
  localparam int          MODE_RECEIVE = 5;
  localparam int          MODE_FAULTS  = 6;
  localparam int          MODE_AMO     = 7;
  localparam int          MODE_DRAM    = 8;

  localparam int unsigned STALL_MARGIN = 32;
  localparam int unsigned MOVE_LIMIT   = 2000;
  localparam int unsigned COMMIT_LIMIT = 40000;
  localparam int unsigned HOST_SENDER  = 8'h63;

  localparam logic [REG_AW-1:0] MBOX_TX_HI  = 16'h4000;
  localparam logic [REG_AW-1:0] MBOX_RX_HI  = 16'h4004;
  localparam logic [REG_AW-1:0] MBOX_DATA   = 16'h4100;

  jv_ref_pkg::jv_ref_model model_ref;
  logic [N_TILES-1:0]      running;
  epoch_t                  epoch_seen;

  // ==========================================================================
  // Layout by mesh size
  // ==========================================================================
  // P0 and P1 take a quarter of the tiles and banks each and P2 the other
  // half, so the 2x2 build has one tile in P0 and in P1 and two in P2
  localparam int unsigned        QUARTER      = N_TILES / 4;
  localparam int unsigned        QUARTER_LOG2 = $clog2(QUARTER);
  localparam int unsigned        NODES_LOG2   = $clog2(N_TILES);
  localparam int unsigned        N_PARTS      = n_partitions(N_TILES);
  localparam int                 P1_FIRST     = QUARTER;
  localparam int                 P2_FIRST     = 2 * QUARTER;
  localparam int                 LAST_TILE    = N_TILES - 1;
  localparam logic [N_TILES-1:0] P0_TILES     = (N_TILES'(1) << QUARTER) - 1;
  localparam logic [N_TILES-1:0] P1_TILES     = P0_TILES << QUARTER;
  localparam logic [N_TILES-1:0] P2_TILES     = ~(P0_TILES | P1_TILES);
  localparam logic [31:0]        BANK_BYTES   = 32'h0002_0000;
  localparam logic [31:0]        P0_WINDOW    = 32'(QUARTER) * BANK_BYTES;

  initial model_ref = jv_ref_pkg::jv_ref_model::get();

  // ==========================================================================
  // Longest gap between scalar responses, per tile
  // ==========================================================================
  bit              gap_watch;
  longint unsigned gap_now[N_TILES];
  longint unsigned gap_max[N_TILES];

  for (genvar n = 0; n < N_TILES; n++) begin : g_gap
    always @(posedge clk) begin
      if (!rst_eff) begin
        gap_now[n] = 0;
      end else if (dut.g_node[n].u_node.u_tile.lsu_mem.rsp_valid
                   && dut.g_node[n].u_node.u_tile.lsu_mem.rsp_ready) begin
        gap_now[n] = 0;
      end else begin
        gap_now[n]++;
        if (gap_watch && gap_now[n] > gap_max[n]) gap_max[n] = gap_now[n];
      end
    end
  end

  // Vector memory port of one tile, as the NI sees it
  int              vport_tile = -1;
  int unsigned     vport_requests;
  int unsigned     vport_writes;
  int unsigned     vport_responses;
  int unsigned     vport_refused;
  int unsigned     vport_peak;
  int unsigned     vport_active;
  longint unsigned vport_latency_sum;
  longint unsigned vport_sent[$];

  task automatic vport_clear();
    vport_requests    = 0;
    vport_writes      = 0;
    vport_responses   = 0;
    vport_refused     = 0;
    vport_peak        = 0;
    vport_active      = 0;
    vport_latency_sum = 0;
    vport_sent.delete();
  endtask

  for (genvar n = 0; n < N_TILES; n++) begin : g_vport
    always @(posedge clk) begin
      if (rst_eff && vport_tile == n) begin
        if (dut.g_node[n].u_node.u_tile.vlsu_mem.req_valid) begin
          if (dut.g_node[n].u_node.u_tile.vlsu_mem.req_ready) begin
            vport_requests++;
            if (dut.g_node[n].u_node.u_tile.vlsu_mem.req_op == OP_WRITE) vport_writes++;
            vport_sent.push_back(cycle);
          end else begin
            vport_refused++;
          end
        end
        if (dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_valid
            && dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_ready
            && dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_last && vport_sent.size() != 0) begin
          vport_responses++;
          vport_latency_sum += cycle - vport_sent.pop_front();
        end
        if (vport_sent.size() > vport_peak) vport_peak = vport_sent.size();
        if (vport_sent.size() != 0 || dut.g_node[n].u_node.u_tile.vlsu_mem.req_valid) begin
          vport_active++;
        end
      end
    end
  end

  // Open vector requests of the probed tile when a COMMIT write is accepted
  int commit_open = -1;

  always @(posedge clk) begin
    if (rst_eff && vport_tile >= 0 && model_ref != null && s_axil_awvalid && s_axil_awready
        && {s_axil_awaddr[REG_AW-1:2], 2'b00} == REG_COMMIT) begin
      commit_open = int'(model_ref.outstanding(vport_tile, jv_ref_pkg::PORT_VLSU));
    end
  end

  // Fullest the first mailbox of P0 gets while the gap window is open
  int unsigned mbox_fill_max;

  always @(posedge clk) begin
    if (gap_watch && model_ref != null && model_ref.mbox_word[0].size() > mbox_fill_max) begin
      mbox_fill_max = model_ref.mbox_word[0].size();
    end
  end

  // Cycles in which the watched tile has quiesce low
  int          quiesce_watch = -1;
  int unsigned quiesce_drops = 0;

  always @(posedge clk) begin
    if (quiesce_watch >= 0 && model_ref != null && !model_ref.quiesce_level[quiesce_watch]) begin
      quiesce_drops++;
    end
  end

  // Tile of the drain tests that holds DRAM writes open
  localparam int SLOW_TILE = QUARTER > 1 ? P1_FIRST + 1 : P1_FIRST;

  // ==========================================================================
  // AXI stall window opened by a test
  // ==========================================================================
  // The DRAM model's READY variables are forced at the falling edge, as the
  // stall module does, so the model and the array see the same handshakes
  // The window runs in a module process of its own, because Verilator
  // refuses a force that is reached from a class method.
  bit          axi_stalled       = 1'b0;
  bit          axi_stall_request = 1'b0;
  int unsigned axi_stall_cycles  = 0;

  initial begin
    forever begin
      wait (axi_stall_request);
      axi_stall_request = 1'b0;
      @(negedge clk);
      force u_dram.awready = 1'b0;
      force u_dram.wready = 1'b0;
      force u_dram.arready = 1'b0;
      axi_stalled = 1'b1;
      for (int i = 0; i < int'(axi_stall_cycles) && axi_stalled; i++) @(negedge clk);
      release u_dram.awready;
      release u_dram.wready;
      release u_dram.arready;
      axi_stalled = 1'b0;
    end
  end

  function automatic void axi_stall_start(int unsigned cycles);
    axi_stall_cycles  = cycles;
    axi_stall_request = 1'b1;
  endfunction

  function automatic void axi_stall_stop();
    axi_stalled = 1'b0;
  endfunction

  // Synchronization tests
  localparam int BARRIER_ROUNDS = 16;
  localparam int MBOX_WORDS     = 8;

  // Random partition table
  typedef struct {
    int                 parts;
    logic [N_TILES-1:0] members  [8];
    int                 bank_log2[8];
    logic [63:0]        banks    [8];
    int                 pwr      [N_TILES];
    bit                 reset    [N_TILES];
  } table_t;

  // FIR throughput with a move
  localparam int          PERF_WINDOW   = 30000;
  localparam int          PERF_LOSS_PCT = 2;
  localparam logic [63:0] PERF_FIR      = 1;
  localparam logic [63:0] PERF_FREE     = 2;

  import jv_ref_dma_pkg::*;

  localparam int unsigned DMA_LIMIT     = 200000;
  localparam int unsigned DMA_GAP_SLACK = 64;

  // ==========================================================================
  // DMA channels
  // ==========================================================================
  // Partition layout seen by the channels, every DRAM window at AXI address 0
  logic [63:0] dma_part_banks[3];
  int          dma_part_log2 [3];

  // ==========================================================================
  // AXI monitor of the DMA IDs
  // ==========================================================================
  bit              dma_dir       [DMA_CHANNELS];
  logic [39:0]     dma_window_lo [DMA_CHANNELS];
  logic [39:0]     dma_window_hi [DMA_CHANNELS];
  int unsigned     dma_bursts_seen[DMA_CHANNELS];
  longint unsigned dma_last_burst[DMA_CHANNELS];
  longint unsigned dma_gap_max   [DMA_CHANNELS];
  bit              dma_gap_watch;

  initial begin
    dma_gap_watch = 1'b0;
    for (int c = 0; c < DMA_CHANNELS; c++) begin
      dma_dir[c]         = 1'b0;
      dma_window_lo[c]   = '0;
      dma_window_hi[c]   = '0;
      dma_bursts_seen[c] = 0;
      dma_last_burst[c]  = 0;
      dma_gap_max[c]     = 0;
    end
  end

  function automatic void dma_axi_check(string channel_name, bit write, logic [3:0] id,
                                        logic [39:0] addr, logic [7:0] len);
    int          c;
    longint      bytes;
    c     = int'(id) - 12;
    bytes = (longint'(len) + 1) * 32;
    dma_bursts_seen[c]++;
    if (dma_gap_watch && cycle - dma_last_burst[c] > dma_gap_max[c]) begin
      dma_gap_max[c] = cycle - dma_last_burst[c];
    end
    dma_last_burst[c] = cycle;
    if (write != dma_dir[c]) begin
      fail($sformatf("DMA %0d: %s burst at %h against DIR %0d", c, channel_name, addr, dma_dir[c]));
    end
    if (len > 8'd15 || len[0] != 1'b1 || addr[5:0] != '0) begin
      fail($sformatf("DMA %0d: %s burst at %h with len %0d is not whole words", c, channel_name,
                     addr, len));
    end
    if ((longint'(addr) % DMA_PAGE_BYTES) + bytes > DMA_PAGE_BYTES) begin
      fail($sformatf("DMA %0d: %s burst at %h len %0d crosses 4 KiB", c, channel_name, addr, len));
    end
    if (addr < dma_window_lo[c] || longint'(addr) + bytes > longint'(dma_window_hi[c])) begin
      fail($sformatf("DMA %0d: %s burst at %h outside the block %h to %h", c, channel_name, addr,
                     dma_window_lo[c], dma_window_hi[c]));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_eff) begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid >= 4'd12) begin
        dma_axi_check("AR", 1'b0, m_axi_arid, m_axi_araddr, m_axi_arlen);
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid >= 4'd12) begin
        dma_axi_check("AW", 1'b1, m_axi_awid, m_axi_awaddr, m_axi_awlen);
      end
    end
  end

  // ==========================================================================
  // System tests
  // ==========================================================================
  // The helpers and tests are static methods of a class, because Verilator
  // compiles a class method once, where it inlines a module task at every
  // call site. Module state stays outside the class.
  class sys_tests;

    static function automatic logic [N_TILES-1:0] tile_bit(int tile);
      return N_TILES'(1) << tile;
    endfunction

    static function automatic logic [39:0] role_addr(int tile, int index);
      return ROLE_AXI + 40'(64 * tile + 8 * index);
    endfunction

    static function automatic void set_role(int tile, int mode, longint param = 0, longint count = 0,
                                            longint delay = 0, longint flags = 0);
      u_dram.poke64(role_addr(tile, R_MODE), 64'(mode));
      u_dram.poke64(role_addr(tile, R_STOP), 64'd0);
      u_dram.poke64(role_addr(tile, R_PROGRESS), 64'd0);
      u_dram.poke64(role_addr(tile, R_PARAM), 64'(param));
      u_dram.poke64(role_addr(tile, R_RESULT), 64'd0);
      u_dram.poke64(role_addr(tile, R_COUNT), 64'(count));
      u_dram.poke64(role_addr(tile, R_DELAY), 64'(delay));
      u_dram.poke64(role_addr(tile, R_FLAGS), 64'(flags));
    endfunction

    static function automatic logic [63:0] role_word(int tile, int index);
      return u_dram.peek64(role_addr(tile, index));
    endfunction

    static function automatic logic [63:0] progress(int tile);
      return role_word(tile, R_PROGRESS);
    endfunction

    static function automatic logic [63:0] bank_run(int first, int count);
      logic [63:0] list;
      list = '0;
      for (int i = 0; i < count; i++) list[4*i+:4] = 4'(first + i);
      return list;
    endfunction

    static function automatic logic [N_TILES-1:0] tile_run(int first, int count);
      logic [N_TILES-1:0] mask;
      mask = '0;
      for (int i = 0; i < count; i++) mask[first+i] = 1'b1;
      return mask;
    endfunction

    static function automatic logic [REG_AW-1:0] part_reg(int part, logic [5:0] offset);
      return REG_PART_BASE + REG_AW'(PART_REG_STRIDE * part) + REG_AW'(offset);
    endfunction

    // Register write that must answer as stated
    static task automatic reg_write(logic [REG_AW-1:0] addr, logic [31:0] data,
                                    logic [1:0] want = AXI_OKAY);
      logic [1:0] resp;
      u_host.write(addr, data, resp);
      if (resp != want) fail($sformatf("write %h to %h answered %0d, expected %0d", data, addr,
                                       resp, want));
    endtask

    static task automatic reg_read(logic [REG_AW-1:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      u_host.read(addr, data, resp);
      if (resp != AXI_OKAY) fail($sformatf("read of %h answered %0d", addr, resp));
    endtask

    static task automatic part_define(int part, bit valid, int bank_log2, logic [63:0] banks,
                                      logic [N_TILES-1:0] members, bit dram_en = 1'b1,
                                      logic [39:0] dram_base = '0, int dram_log2 = 31);
      reg_write(part_reg(part, PREG_CTRL), {11'd0, 5'(dram_log2), 7'd0, dram_en, 1'b0, 3'(bank_log2),
                                            3'd0, valid});
      reg_write(part_reg(part, PREG_MEMBERS), 32'(members));
      reg_write(part_reg(part, PREG_BANKS0), banks[31:0]);
      reg_write(part_reg(part, PREG_BANKS1), banks[63:32]);
      reg_write(part_reg(part, PREG_DRAM_LO), dram_base[31:0]);
      reg_write(part_reg(part, PREG_DRAM_HI), {24'd0, dram_base[39:32]});
    endtask

    static task automatic part_members(int part, logic [N_TILES-1:0] members);
      reg_write(part_reg(part, PREG_MEMBERS), 32'(members));
    endtask

    static task automatic tile_config(int tile, int pwr, bit halt = 1'b0, bit reset = 1'b0);
      reg_write(REG_TILE_CFG + REG_AW'(4 * tile), 32'(pwr) | (32'(halt) << 4) | (32'(reset) << 8));
    endtask

    static task automatic shadow_load();
      reg_write(REG_SHADOW_LOAD, 32'h1);
    endtask

    // Every partition and tile register read back, each compared by the model
    static task automatic read_table();
      logic [31:0] data;
      for (int p = 0; p < int'(n_partitions(N_TILES)); p++) begin
        for (int offset = 0; offset <= 'h14; offset += 4) reg_read(part_reg(p, 6'(offset)), data);
      end
      for (int t = 0; t < N_TILES; t++) reg_read(REG_TILE_CFG + REG_AW'(4 * t), data);
      reg_read(REG_DRAIN_TIMEOUT, data);
      reg_read(REG_PWR_TIMEOUT, data);
    endtask

    static task automatic read_status(output logic [31:0] status);
      reg_read(REG_PART_STATUS, status);
    endtask

    // Writes COMMIT and waits for the interrupt. cycles counts from the cycle
    // the write is presented to the cycle irq_o rises.
    static task automatic commit(part_result_e want, output longint unsigned cycles,
                                 input int unsigned limit = COMMIT_LIMIT);
      logic [31:0]     status;
      logic [31:0]     irq_status;
      longint unsigned start;
      epoch_t          earlier;
      reg_write(REG_IRQ_STATUS, 32'h3);
      read_status(status);
      earlier = status[15:8];
      if (want != PRES_OK && want != PRES_INVALID && want != PRES_BUSY) begin
        model_ref.expect_commit_result(want);
      end
      start = cycle;
      reg_write(REG_COMMIT, 32'h1);
      while (!irq_o && cycle - start < limit) @(posedge clk);
      cycles = cycle - start;
      if (!irq_o) begin
        fail($sformatf("no interrupt within %0d cycles of COMMIT", limit));
        return;
      end
      repeat (4) @(posedge clk);
      read_status(status);
      reg_read(REG_IRQ_STATUS, irq_status);
      if (status[0]) fail($sformatf("PART_STATUS %h still busy after the interrupt", status));
      if (status[6:4] != 3'(want)) begin
        fail($sformatf("commit result %0d, expected %s", status[6:4], want.name()));
      end
      if (irq_status[1:0] != ((want == PRES_OK) ? 2'b01 : 2'b10)) begin
        fail($sformatf("IRQ_STATUS %h after a commit with result %s", irq_status, want.name()));
      end
      if (want == PRES_OK && status[15:8] == earlier) fail("epoch unchanged by an accepted commit");
      if (want != PRES_OK && status[15:8] != earlier) begin
        fail($sformatf("epoch %0d to %0d by a commit ending %s", earlier, status[15:8], want.name()));
      end
      epoch_seen = status[15:8];
      reg_write(REG_IRQ_STATUS, 32'h3);
      $display("tb: commit %s in %0d cycles, epoch %0d", want.name(), cycles, epoch_seen);
    endtask

    // Layout of most tests, at 4x4 P0 tiles 0-3 on banks 0-3, P1 tiles 4-7 on
    // banks 4-7, P2 tiles 8-15 on banks 8-15
    static task automatic layout_three();
      longint unsigned cycles;
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P0_TILES);
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), P1_TILES);
      part_define(2, 1'b1, QUARTER_LOG2 + 1, bank_run(P2_FIRST, 2 * QUARTER), P2_TILES);
      for (int t = 0; t < N_TILES; t++) tile_config(t, PWR_ON);
      commit(PRES_OK, cycles);
    endtask

    // P2 on the lower half of its banks, a bank change of P2 alone
    static task automatic p2_shrink();
      part_define(2, 1'b1, QUARTER_LOG2, bank_run(P2_FIRST, QUARTER), P2_TILES);
    endtask

    static task automatic begin_part_test(string name);
      load_program(name);
      running = '0;
      reg_write(REG_IRQ_ENABLE, 32'h3);
    endtask

    static task automatic start_roles(logic [N_TILES-1:0] mask);
      for (int t = 0; t < N_TILES; t++) begin
        if (mask[t]) begin
          start_tile(t, 64'(TILE_ADDR_DRAM));
          running[t] = 1'b1;
        end
      end
    endtask

    static task automatic wait_progress(logic [N_TILES-1:0] mask, logic [63:0] above, int unsigned limit,
                                        string what);
      longint unsigned start;
      bit              done;
      start = cycle;
      do begin
        repeat (32) @(posedge clk);
        done = 1'b1;
        for (int t = 0; t < N_TILES; t++) if (mask[t] && progress(t) <= above) done = 1'b0;
      end while (!done && cycle - start < limit);
      if (!done) begin
        for (int t = 0; t < N_TILES; t++) begin
          if (mask[t] && progress(t) <= above) begin
            fail($sformatf("%s: tile %0d progress %0d, not above %0d after %0d cycles", what, t,
                           progress(t), above, limit));
          end
        end
      end
    endtask

    // Every tile of mask moves on within limit cycles
    static task automatic expect_progress(logic [N_TILES-1:0] mask, int unsigned limit, string what);
      logic [63:0]     earlier[N_TILES];
      longint unsigned start;
      bit              done;
      for (int t = 0; t < N_TILES; t++) earlier[t] = progress(t);
      start = cycle;
      do begin
        repeat (32) @(posedge clk);
        done = 1'b1;
        for (int t = 0; t < N_TILES; t++) if (mask[t] && progress(t) == earlier[t]) done = 1'b0;
      end while (!done && cycle - start < limit);
      for (int t = 0; t < N_TILES; t++) begin
        if (mask[t] && progress(t) == earlier[t]) begin
          fail($sformatf("%s: tile %0d makes no progress in %0d cycles", what, t, limit));
        end
      end
    endtask

    // Stops the roles of the running tiles and collects their exit codes
    static task automatic stop_roles();
      for (int t = 0; t < N_TILES; t++) if (running[t]) u_dram.poke64(role_addr(t, R_STOP), 64'd1);
      tile_mask = 64'(running);
      wait_tohost();
    endtask

    static task automatic finish_part_test();
      if (model_ref.n_owner_err != 0) begin
        fail($sformatf("%0d ownership errors at the banks", model_ref.n_owner_err));
      end
    endtask


    // Longest gap between scalar responses, per tile
    static task automatic gap_begin();
      for (int t = 0; t < N_TILES; t++) gap_max[t] = 0;
      gap_watch = 1'b1;
    endtask

    static task automatic gap_end(output longint unsigned gaps[N_TILES]);
      gap_watch = 1'b0;
      gaps      = gap_max;
    endtask

    // Commit with the tiles of watch measured against a baseline window
    static task automatic commit_watched(part_result_e want, logic [N_TILES-1:0] watch,
                                         output longint unsigned cycles);
      longint unsigned base[N_TILES];
      longint unsigned during[N_TILES];
      gap_begin();
      repeat (3000) @(posedge clk);
      gap_end(base);
      gap_begin();
      commit(want, cycles);
      repeat (200) @(posedge clk);
      gap_end(during);
      for (int t = 0; t < N_TILES; t++) begin
        if (watch[t] && during[t] > base[t] + STALL_MARGIN) begin
          fail($sformatf("tile %0d stalls %0d cycles during the commit, %0d before it", t,
                         during[t], base[t]));
        end
      end
    endtask

    // =========================================================================
    // Moves, bank changes and gating
    // =========================================================================
    static task automatic test_top_move(int first, int count);
      longint unsigned    cycles;
      logic [N_TILES-1:0] moved;
      logic [N_TILES-1:0] others;
      begin_part_test("top_reconfig");
      layout_three();
      moved  = tile_run(first, count);
      others = ~moved;
      for (int t = 0; t < N_TILES; t++) set_role(t, moved[t] ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      // Out of P1 into P0 and back, the moved tiles running
      for (int round = 0; round < 2; round++) begin
        if (round == 0) begin
          part_members(0, P0_TILES | moved);
          part_members(1, P1_TILES & ~moved);
        end else begin
          part_members(0, P0_TILES);
          part_members(1, P1_TILES);
        end
        commit_watched(PRES_OK, others, cycles);
        $display("tb: move of %0d tiles took %0d cycles (limit %0d)", count, cycles, MOVE_LIMIT);
        if (cycles > MOVE_LIMIT) fail($sformatf("move took %0d cycles", cycles));
        expect_progress('1, 50000, "after the move");
      end
      stop_roles();
      finish_part_test();
    endtask

    static task automatic test_top_bank_change();
      longint unsigned cycles;
      logic [63:0]     banks;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, P2_TILES[t] ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      // P2 shrinks to the lower half of its banks, then takes the upper half
      // back in front of them
      p2_shrink();
      commit_watched(PRES_OK, ~P2_TILES, cycles);
      expect_progress(P2_TILES, 50000, "after the first bank change");
      banks = bank_run(P2_FIRST + QUARTER, QUARTER);
      banks |= bank_run(P2_FIRST, QUARTER) << (4 * QUARTER);
      part_define(2, 1'b1, QUARTER_LOG2 + 1, banks, P2_TILES);
      commit_watched(PRES_OK, ~P2_TILES, cycles);
      expect_progress(P2_TILES, 50000, "after the second bank change");
      stop_roles();
      finish_part_test();
    endtask

    // AMOs of P2 meet the reassignment of half of its banks to P3
    static task automatic test_top_amo_bank_reassign();
      longint unsigned cycles;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, P2_TILES[t] ? MODE_AMO : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");
      for (int round = 0; round < 3; round++) begin
        p2_shrink();
        part_define(3, 1'b1, QUARTER_LOG2, bank_run(P2_FIRST + QUARTER, QUARTER), '0);
        commit_watched(PRES_OK, ~P2_TILES, cycles);
        expect_progress(P2_TILES, 50000, "AMOs after the reassignment");
        part_define(3, 1'b0, 0, '0, '0);
        part_define(2, 1'b1, QUARTER_LOG2 + 1, bank_run(P2_FIRST, 2 * QUARTER), P2_TILES);
        commit_watched(PRES_OK, ~P2_TILES, cycles);
        expect_progress(P2_TILES, 50000, "AMOs after the return");
      end
      stop_roles();
      $display("tb: %0d AMOs checked at the banks", model_ref.n_bank_req);
      finish_part_test();
    endtask

    static task automatic test_top_clock_gate();
      localparam int VICTIM_TILE = N_TILES - 2;
      longint unsigned cycles;
      logic [63:0]     frozen;
      logic [31:0]     data;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      tile_config(VICTIM_TILE, PWR_CLOCK);
      commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h13) fail($sformatf("clock-gated tile STATUS %h, expected 13", data));
      tile_action(VICTIM_TILE, TCTRL_RESUME, AXI_SLVERR, "RESUME of a clock-gated tile");
      frozen = progress(VICTIM_TILE);
      repeat (3000) @(posedge clk);
      if (progress(VICTIM_TILE) != frozen) fail("clock-gated tile makes progress");

      // Wake with action resume: the loop continues where it stopped
      tile_config(VICTIM_TILE, PWR_ON);
      commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
      wait_progress(N_TILES'(1) << VICTIM_TILE, frozen, 50000, "after the wake");
      stop_roles();
      finish_part_test();
    endtask

    // Power-gated tile loses its TCM, so it is started again after power-up
    static task automatic test_top_power_gate();
      localparam int VICTIM_TILE = LAST_TILE;
      longint unsigned cycles;
      logic [31:0]     data;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      tile_config(VICTIM_TILE, PWR_POWER);
      commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
      running[VICTIM_TILE] = 1'b0;
      if (!tile_pwr_req_o[VICTIM_TILE] || !tile_pwr_ack_i[VICTIM_TILE]) begin
        fail("power request or acknowledge low after power gating");
      end
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h27) fail($sformatf("power-gated tile STATUS %h, expected 27", data));
      tile_action(VICTIM_TILE, TCTRL_START, AXI_SLVERR, "START of a power-gated tile");

      tile_config(VICTIM_TILE, PWR_ON);
      commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
      if (tile_pwr_req_o[VICTIM_TILE]) fail("power request still high after power-up");
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("powered-up tile STATUS %h, expected 3", data));
      tile_action(VICTIM_TILE, TCTRL_RESUME, AXI_OKAY, "RESUME after power-up");
      repeat (500) @(posedge clk);
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("RESUME woke a powered-up tile (STATUS %h)", data));

      set_role(VICTIM_TILE, MODE_CHECKED);
      start_roles(N_TILES'(1) << VICTIM_TILE);
      wait_progress(N_TILES'(1) << VICTIM_TILE, 20, 100000, "restart after power-up");
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Aborted, refused and failed commits
    // =========================================================================

    // The slow tile keeps DRAM writes open through an AXI stall, so it cannot
    // report quiesced until the stall ends
    static task automatic slow_tile_setup();
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, t == SLOW_TILE ? MODE_DRAM : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");
    endtask

    static task automatic move_slow_tile(bit out);
      part_members(0, P0_TILES | (out ? tile_bit(SLOW_TILE) : '0));
      part_members(1, P1_TILES & ~(out ? tile_bit(SLOW_TILE) : '0));
    endtask

    static task automatic test_top_drain_timeout(bit host_abort);
      longint unsigned cycles;
      logic [31:0]     status;
      slow_tile_setup();
      if (!host_abort) reg_write(REG_DRAIN_TIMEOUT, 32'd200);
      move_slow_tile(1'b1);
      axi_stall_start(3000);
      repeat (50) @(posedge clk);
      if (host_abort) begin
        fork
          commit(PRES_ABORTED, cycles);
          begin
            repeat (300) @(posedge clk);
            reg_write(REG_ABORT, 32'h1);
          end
        join
      end else begin
        commit(PRES_DRAIN_TIMEOUT, cycles);
      end

      // The old table is in force and reads back through SHADOW_LOAD
      shadow_load();
      read_table();
      wait (!axi_stalled);
      expect_progress(N_TILES'(1) << SLOW_TILE, 50000, "slow tile after abort");

      // An ABORT with no sequence running changes nothing
      reg_write(REG_ABORT, 32'h1);
      repeat (50) @(posedge clk);
      read_status(status);
      if (status[6:4] != 3'(host_abort ? PRES_ABORTED : PRES_DRAIN_TIMEOUT) || irq_o) begin
        fail($sformatf("ABORT while idle: PART_STATUS %h, irq_o %0b", status, irq_o));
      end

      // The same move with the default timeout goes through
      reg_write(REG_DRAIN_TIMEOUT, 32'd4096);
      move_slow_tile(1'b1);
      commit(PRES_OK, cycles);
      stop_roles();
      finish_part_test();
    endtask

    // Wake of a power-gated tile with the power acknowledge withheld
    static task automatic test_pwrup_timeout();
      localparam int SLEEPER = P2_FIRST - 1;
      longint unsigned cycles;
      logic [31:0]     status;
      logic [31:0]     data;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, t == SLEEPER ? MODE_IDLE : (P2_TILES[t] ? MODE_FREE : MODE_CHECKED));
      end
      start_roles('1 & ~(N_TILES'(1) << SLEEPER));
      wait_progress('1 & ~(N_TILES'(1) << SLEEPER), 20, 100000, "start");
      tile_config(SLEEPER, PWR_POWER);
      commit(PRES_OK, cycles);

      reg_write(REG_PWR_TIMEOUT, 32'd200);
      u_pwr.set_never_ack(SLEEPER, 1'b1);
      tile_config(SLEEPER, PWR_ON);
      p2_shrink();
      commit(PRES_PWR_TIMEOUT, cycles);
      if (model_ref.quiesced_by_commit() != '0) begin
        fail($sformatf("tiles %h quiesced by a commit that timed out in power-up",
                       model_ref.quiesced_by_commit()));
      end
      if (!tile_pwr_req_o[SLEEPER]) fail("power request not raised again after the timeout");
      reg_read(tile_reg(SLEEPER, TREG_STATUS), data);
      if (data[5:4] != 2'd2) fail($sformatf("tile STATUS %h after power-up timeout", data));
      shadow_load();
      read_table();

      u_pwr.set_never_ack(SLEEPER, 1'b0);
      tile_config(SLEEPER, PWR_ON);
      p2_shrink();
      commit(PRES_OK, cycles);
      read_status(status);
      stop_roles();
      finish_part_test();
    endtask

    // One commit per validation rule, each refused with nothing changed
    static task automatic invalid_commit(string rule);
      longint unsigned cycles;
      $display("tb: invalid table, %s", rule);
      commit(PRES_INVALID, cycles);
      shadow_load();
    endtask

    static task automatic test_top_commit_invalid();
      longint unsigned cycles;
      localparam int GATED_TILE = P2_FIRST - 1;
      begin_part_test("top_reconfig");
      layout_three();
      p2_shrink();
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");
      shadow_load();

      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER) & ~64'hF, P1_TILES);
      invalid_commit("bank 0 in two partitions");
      part_define(1, 1'b1, 1, {56'd0, 4'(P1_FIRST), 4'(P1_FIRST)}, P1_TILES);
      invalid_commit("first bank of P1 twice in one list");
      part_define(2, 1'b1, NODES_LOG2 + 1, bank_run(P2_FIRST, 2 * QUARTER), P2_TILES);
      invalid_commit("bank_log2 above the node count");
      part_members(2, P2_TILES & ~tile_bit(LAST_TILE));
      part_define(N_PARTS - 1, 1'b0, 0, 64'h0, tile_bit(LAST_TILE));
      invalid_commit("member of an invalid partition");
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), P1_TILES, 1'b1, 40'h1000, 31);
      invalid_commit("DRAM window not aligned");
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), P1_TILES, 1'b1, 40'h0, 5);
      invalid_commit("dram_log2 below 6");
      tile_config(GATED_TILE, 3);
      invalid_commit("power state 3");
      tile_config(GATED_TILE, PWR_CLOCK, 1'b0, 1'b1);
      invalid_commit("reset of a tile gated in the shadow table");
      part_members(0, P0_TILES | tile_bit(P1_FIRST));
      invalid_commit("first tile of P1 in two partitions");

      // Reset of a tile gated in the active table
      tile_config(GATED_TILE, PWR_CLOCK);
      set_role(GATED_TILE, MODE_CHECKED);
      commit(PRES_OK, cycles);
      shadow_load();
      tile_config(GATED_TILE, PWR_ON, 1'b0, 1'b1);
      invalid_commit("reset of a tile gated in the active table");

      // The DRAM rule does not apply with dram_en clear
      tile_config(GATED_TILE, PWR_ON);
      part_define(3, 1'b1, 0, 64'(P2_FIRST + QUARTER), '0, 1'b0, 40'h1000, 3);
      commit(PRES_OK, cycles);
      part_define(3, 1'b0, 0, 64'd0, '0);
      commit(PRES_OK, cycles);
      stop_roles();
      finish_part_test();
    endtask

    // COMMIT and shadow writes while a sequence runs
    static task automatic test_top_commit_busy();
      longint unsigned cycles;
      logic [31:0]     status;
      logic [31:0]     irq_status;
      epoch_t          earlier;
      longint unsigned start;
      slow_tile_setup();
      read_status(status);
      earlier = status[15:8];
      move_slow_tile(1'b1);
      axi_stall_start(1500);
      repeat (50) @(posedge clk);
      reg_write(REG_IRQ_STATUS, 32'h3);
      reg_write(REG_COMMIT, 32'h1);
      repeat (200) @(posedge clk);
      read_status(status);
      if (!status[0]) fail($sformatf("PART_STATUS %h not busy during the drain", status));
      reg_write(part_reg(3, PREG_CTRL), 32'h1, AXI_SLVERR);
      reg_write(REG_TILE_CFG, 32'h1, AXI_SLVERR);
      reg_write(REG_DRAIN_TIMEOUT, 32'd10, AXI_SLVERR);
      reg_write(REG_COMMIT, 32'h1);
      reg_write(REG_COMMIT, 32'h1);
      start = cycle;
      do begin
        @(posedge clk);
        read_status(status);
      end while (status[0] && cycle - start < COMMIT_LIMIT);
      reg_read(REG_IRQ_STATUS, irq_status);
      if (status[6:4] != 3'(PRES_BUSY)) fail($sformatf("final result %0d, expected BUSY",
                                                      status[6:4]));
      if (status[15:8] == earlier) fail("running commit did not take effect");
      if (irq_status[1:0] != 2'b11) fail($sformatf("IRQ_STATUS %h, expected done and error",
                                                   irq_status));
      reg_write(REG_IRQ_STATUS, 32'h3);
      shadow_load();
      read_table();
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Resets
    // =========================================================================
    // Tile reset in mid-traffic, and a host access in the first cycle after
    // the reset ends
    static task automatic test_top_tile_reset_traffic();
      localparam int VICTIM_TILE = P2_FIRST + 1;
      longint unsigned cycles;
      logic [31:0]     data;
      logic [1:0]      resp;
      bit              seen;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, t == VICTIM_TILE ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");
      tile_config(VICTIM_TILE, PWR_ON, 1'b0, 1'b1);
      seen = 1'b0;
      fork
        commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
        begin
          // Polled on the clock, because the simulator evaluates a wait on a
          // class member before the model exists
          while (!model_ref.tile_in_reset[VICTIM_TILE]) @(posedge clk);
          while (model_ref.tile_in_reset[VICTIM_TILE]) @(posedge clk);
          u_host.read(tile_reg(VICTIM_TILE, TREG_STATUS), data, resp);
          seen = 1'b1;
          if (resp != AXI_OKAY || !data[0]) begin
            fail($sformatf("STATUS read as the tile reset ends: resp %0d data %h", resp, data));
          end
        end
      join
      if (!seen) fail("tile reset never seen");
      running[VICTIM_TILE] = 1'b0;
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("tile STATUS %h after its reset, expected 3", data));
      set_role(VICTIM_TILE, MODE_CHECKED);
      start_roles(N_TILES'(1) << VICTIM_TILE);
      wait_progress(N_TILES'(1) << VICTIM_TILE, 20, 100000, "restart after the tile reset");
      stop_roles();
      finish_part_test();
    endtask

    // A clock-gated and a power-gated tile move into P0 while gated, and a
    // later commit wakes both there
    static task automatic test_gated_move();
      localparam int CLOCK_TILE = P1_FIRST;
      localparam int POWER_TILE = LAST_TILE;
      logic [N_TILES-1:0] gated;
      logic [N_TILES-1:0] others;
      longint unsigned    cycles;
      logic [63:0]        frozen;
      logic [31:0]        data;
      int                 bank;
      int                 row;
      jv_ref_pkg::word_t  word;
      jv_ref_pkg::wmask_t known;
      gated  = tile_bit(CLOCK_TILE) | tile_bit(POWER_TILE);
      others = ~gated;
      begin_part_test("top_reconfig");
      layout_three();

      // The clock-gated tile keeps its loop across the move, so its AMO
      // counter cannot be checked in the new bank
      for (int t = 0; t < N_TILES; t++) set_role(t, t == CLOCK_TILE ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      // Gating in their own partitions
      tile_config(CLOCK_TILE, PWR_CLOCK);
      tile_config(POWER_TILE, PWR_POWER);
      commit_watched(PRES_OK, others, cycles);
      running[POWER_TILE] = 1'b0;
      frozen = progress(CLOCK_TILE);

      // Move while gated
      part_members(0, P0_TILES | gated);
      part_members(1, P1_TILES & ~gated);
      part_members(2, P2_TILES & ~gated);
      commit_watched(PRES_OK, others, cycles);
      $display("tb: move of two gated tiles took %0d cycles", cycles);
      read_table();
      reg_read(tile_reg(CLOCK_TILE, TREG_STATUS), data);
      if (data != 32'h13) fail($sformatf("moved clock-gated tile STATUS %h, expected 13", data));
      reg_read(tile_reg(POWER_TILE, TREG_STATUS), data);
      if (data != 32'h27) fail($sformatf("moved power-gated tile STATUS %h, expected 27", data));
      if (!tile_pwr_req_o[POWER_TILE]) fail("power request dropped by the move");
      repeat (2000) @(posedge clk);
      if (progress(CLOCK_TILE) != frozen) fail("moved clock-gated tile makes progress");

      // Wake in P0
      tile_config(CLOCK_TILE, PWR_ON);
      tile_config(POWER_TILE, PWR_ON);
      commit_watched(PRES_OK, others, cycles);
      reg_read(tile_reg(POWER_TILE, TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("powered-up tile STATUS %h, expected 3", data));
      wait_progress(tile_bit(CLOCK_TILE), frozen + 20, 50000, "clock-gated tile woken in P0");
      set_role(POWER_TILE, MODE_CHECKED);
      start_roles(tile_bit(POWER_TILE));
      wait_progress(tile_bit(POWER_TILE), 20, 100000, "power-gated tile started in P0");

      // Their slots are written in P0's banks
      for (int t = 0; t < N_TILES; t++) begin
        if (!gated[t]) continue;
        shared_location(32'h1000 + 32'(256 * t), bank_run(0, QUARTER), QUARTER_LOG2, bank, row);
        model_ref.smem_read(bank, row, word, known);
        if (known == '0) fail($sformatf("tile %0d wrote nothing to bank %0d row %0d of P0", t,
                                        bank, row));
      end
      stop_roles();
      finish_part_test();
    endtask

    // Array reset while a commit waits in its drain
    static task automatic test_top_reset_mid_commit();
      logic [31:0]     data;
      logic [1:0]      resp;
      longint unsigned cycles;
      slow_tile_setup();
      move_slow_tile(1'b1);
      axi_stall_start(5000);
      repeat (50) @(posedge clk);
      reg_write(REG_COMMIT, 32'h1);
      repeat (300) @(posedge clk);
      reg_read(REG_PART_STATUS, data);
      if (!data[0]) fail("commit not waiting in its drain when the reset lands");

      rst_ni <= 1'b0;
      repeat (6) @(posedge clk);
      axi_stall_stop();
      @(negedge clk);
      rst_ni <= 1'b1;
      @(posedge clk);
      @(posedge clk);

      // First cycle after the reset ends. ACK_WAIT may be set until the
      // reset acknowledges have settled.
      u_host.read(REG_PART_STATUS, data, resp);
      if (resp != AXI_OKAY || (data & ~32'h2) != 32'h0) begin
        fail($sformatf("PART_STATUS after array reset: resp %0d data %h", resp, data));
      end
      repeat (8) @(posedge clk);
      reg_read(REG_PART_STATUS, data);
      if (data != 32'h0) fail($sformatf("PART_STATUS %h 8 cycles after array reset", data));
      reg_read(part_reg(0, PREG_CTRL), data);
      if (data != {11'd0, 5'd31, 7'd0, 1'b1, 1'b0, 3'(NODES_LOG2), 3'd0, 1'b1}) begin
        fail($sformatf("PART_CTRL 0 after reset %h", data));
      end
      reg_read(REG_IRQ_STATUS, data);
      if (data != 0) fail($sformatf("IRQ_STATUS after reset %h", data));
      read_table();

      // The array runs again and commits
      running = '0;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, t == SLOW_TILE ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start after reset");
      move_slow_tile(1'b1);
      commit(PRES_OK, cycles);
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Gate handshake against a late response
    // =========================================================================
    // The tile's DRAM accesses wait in an AXI stall, so the clock gate must
    // wait for their responses
    static task automatic test_top_rsp_during_gate();
      longint unsigned cycles;
      longint unsigned stall_left;
      slow_tile_setup();
      tile_config(SLOW_TILE, PWR_CLOCK);
      axi_stall_start(1200);
      repeat (100) @(posedge clk);
      if (model_ref.outstanding(SLOW_TILE, jv_ref_pkg::PORT_LSU) == 0) begin
        fail("slow tile has no access outstanding when the gate is requested");
      end
      stall_left = 1100;
      commit(PRES_OK, cycles);
      if (cycles < stall_left - 100) begin
        fail($sformatf("gate finished in %0d cycles while a response was held for %0d", cycles,
                       stall_left));
      end
      if (model_ref.outstanding(SLOW_TILE, jv_ref_pkg::PORT_LSU) != 0) begin
        fail("slow tile gated with an access outstanding");
      end
      running[SLOW_TILE] = 1'b1;
      tile_config(SLOW_TILE, PWR_ON);
      commit(PRES_OK, cycles);
      expect_progress(N_TILES'(1) << SLOW_TILE, 50000, "after the wake");
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Counterexamples of the protocol model
    // =========================================================================
    // A clock-gated tile keeps quiesce through an aborted bank change of its
    // partition and leaves it only in the commit that wakes it
    static task automatic test_abort_gated();
      localparam int GATED  = P2_FIRST;
      localparam int HOLDER = LAST_TILE;
      longint unsigned cycles;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, t == HOLDER ? MODE_DRAM : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      tile_config(GATED, PWR_CLOCK);
      commit(PRES_OK, cycles);
      if (!model_ref.quiesce_level[GATED]) fail("clock-gated tile without quiesce");
      quiesce_watch = GATED;

      // Bank change of P2 against a held DRAM access, ended by the drain timeout
      reg_write(REG_DRAIN_TIMEOUT, 32'd300);
      p2_shrink();
      axi_stall_start(2000);
      repeat (50) @(posedge clk);
      commit(PRES_DRAIN_TIMEOUT, cycles);
      wait (!axi_stalled);
      repeat (200) @(posedge clk);
      quiesce_watch = -1;
      if (quiesce_drops != 0) begin
        fail($sformatf("quiesce of gated tile %0d low for %0d cycles after the abort", GATED,
                       quiesce_drops));
      end

      // Wake with the old bank set
      reg_write(REG_DRAIN_TIMEOUT, 32'd4096);
      shadow_load();
      tile_config(GATED, PWR_ON);
      commit(PRES_OK, cycles);
      if (model_ref.quiesce_level[GATED]) fail("woken tile still quiesced");
      expect_progress(tile_bit(GATED), 50000, "after the wake");
      stop_roles();
      finish_part_test();
    endtask

    // Resets of the last tile wrap the epoch from 255 to 1 while tile 0 is
    // left out. The move of tile 0 at the wrap must skip the epoch that tile
    // 0 still reports from its last configuration.
    static task automatic test_epoch_wrap();
      localparam int RESET_TILE = LAST_TILE;
      longint unsigned cycles;
      epoch_t          tile0_epoch;
      epoch_t          earlier;
      int              resets;
      begin_part_test("top_reconfig");
      layout_three();
      tile0_epoch = epoch_seen;
      resets      = 0;
      while (next_epoch(epoch_seen) != tile0_epoch && resets < 300) begin
        earlier = epoch_seen;
        tile_config(RESET_TILE, PWR_ON, 1'b0, 1'b1);
        commit(PRES_OK, cycles);
        resets++;
        if (epoch_seen != next_epoch(earlier)) begin
          fail($sformatf("reset commit %0d moves the epoch from %0d to %0d", resets, earlier,
                         epoch_seen));
        end
      end
      $display("tb: %0d tile resets, epoch %0d, tile 0 last configured at epoch %0d", resets,
               epoch_seen, tile0_epoch);
      if (next_epoch(epoch_seen) != tile0_epoch) fail("epoch never came round to tile 0");

      // Move of tile 0 out of P0, with tile 0 awaited
      earlier = epoch_seen;
      part_members(0, P0_TILES & ~tile_bit(0));
      part_members(1, P1_TILES | tile_bit(0));
      commit(PRES_OK, cycles);
      if (epoch_seen != next_epoch(next_epoch(earlier))) begin
        fail($sformatf("move of tile 0 at the wrap gives epoch %0d after %0d, expected %0d",
                       epoch_seen, earlier, next_epoch(next_epoch(earlier))));
      end
      set_role(0, MODE_CHECKED);
      start_roles(tile_bit(0));
      wait_progress(tile_bit(0), 20, 100000, "tile 0 after the move");
      stop_roles();
      finish_part_test();
    endtask

    static function automatic epoch_t next_epoch(epoch_t epoch);
      return (epoch == 8'd255) ? 8'd1 : epoch + 8'd1;
    endfunction

    // =========================================================================
    // Synchronization unit
    // =========================================================================

    static task automatic host_send(int mbox, logic [31:0] high, logic [31:0] low,
                                    logic [1:0] want = AXI_OKAY);
      reg_write(MBOX_TX_HI, high);
      reg_write(MBOX_DATA + REG_AW'(8 * mbox), low, want);
    endtask

    // Sends one word, retrying while the mailbox holds eight
    static task automatic host_send_wait(int mbox, logic [31:0] high, logic [31:0] low);
      logic [1:0]      resp;
      longint unsigned start;
      start = cycle;
      do begin
        reg_write(MBOX_TX_HI, high);
        u_host.write(MBOX_DATA + REG_AW'(8 * mbox), low, resp);
      end while (resp != AXI_OKAY && cycle - start < 20000);
      if (resp != AXI_OKAY) fail($sformatf("mailbox %0d stays full for 20000 cycles", mbox));
    endtask

    // Receives one word, retrying while the mailbox is empty
    static task automatic host_receive(int mbox, output logic [63:0] word, input int unsigned limit);
      logic [31:0]     low;
      logic [31:0]     high;
      logic [1:0]      resp;
      longint unsigned start;
      start = cycle;
      do begin
        u_host.read(MBOX_DATA + REG_AW'(8 * mbox), low, resp);
      end while (resp != AXI_OKAY && cycle - start < limit);
      if (resp != AXI_OKAY) begin
        fail($sformatf("host receive from mailbox %0d: nothing in %0d cycles", mbox, limit));
        word = '0;
        return;
      end
      reg_read(MBOX_RX_HI, high);
      word = {high, low};
    endtask

    static function automatic logic [63:0] host_word(int mbox, int number);
      return {8'(HOST_SENDER), 8'(mbox % 4), 48'(number)};
    endfunction

    // Barriers at every partition size of one tile, two, four and up to half
    // the array, and a last partition of one tile. Partition p holds the banks
    // of its own tiles.
    static task automatic test_sync_barrier_sizes();
      longint unsigned cycles;
      int              part_of[N_TILES];
      int              first;
      int              size;
      int              part;
      begin_part_test("top_reconfig");
      first = 0;
      size  = 1;
      part  = 0;
      while (first < N_TILES) begin
        if (first + size >= N_TILES) size = N_TILES - first;
        part_define(part, 1'b1, $clog2(size), bank_run(first, size), tile_run(first, size));
        for (int t = first; t < first + size; t++) part_of[t] = part;
        first += size;
        size = (first + 2 * size < N_TILES) ? 2 * size : 1;
        part++;
      end
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, MODE_BARRIER, part_of[t] % 4, BARRIER_ROUNDS, $urandom_range(40), 1);
      end
      start_roles('1);
      wait_progress('1, BARRIER_ROUNDS - 1, 200000, "barrier rounds");
      for (int t = 0; t < N_TILES; t++) begin
        if (role_word(t, R_RESULT) != BARRIER_ROUNDS) begin
          fail($sformatf("tile %0d last generation %0d, expected %0d", t, role_word(t, R_RESULT),
                         BARRIER_ROUNDS));
        end
      end
      tile_mask = '1;
      wait_tohost();
      finish_part_test();
    endtask

    // Mailboxes between tiles and with the host. The 2x2 build has room for
    // one pair per half and no two-sender case.
    static task automatic test_sync_mbox();
      localparam int WORDS     = 24;
      localparam int HALF      = N_TILES / 2;
      localparam int HOST_PART = N_TILES >= 16 ? 0 : 1;
      localparam int FROM_HOST = N_TILES >= 16 ? 5 : HALF + 1;
      localparam int TO_HOST   = N_TILES >= 16 ? 6 : HALF;
      longint unsigned cycles;
      logic [63:0]     word;
      begin_part_test("top_reconfig");
      part_define(0, 1'b1, NODES_LOG2 - 1, bank_run(0, HALF), tile_run(0, HALF));
      part_define(1, 1'b1, NODES_LOG2 - 1, bank_run(HALF, HALF), tile_run(HALF, HALF));
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      set_role(0, MODE_SEND, 0, WORDS, 3);
      set_role(1, MODE_RECEIVE, 0, WORDS, 17);
      set_role(FROM_HOST, MODE_RECEIVE, 2, WORDS);
      set_role(TO_HOST, MODE_SEND, 3, WORDS);
      if (N_TILES >= 16) begin
        set_role(2, MODE_SEND, 1, WORDS);
        set_role(3, MODE_SEND, 1, WORDS, 9);
        set_role(4, MODE_RECEIVE, 1, 2 * WORDS);
        set_role(HALF, MODE_SEND, 0, WORDS);
        set_role(HALF + 1, MODE_RECEIVE, 0, WORDS);
      end
      start_roles('1);

      // Host to one tile on mailbox 2, another tile to the host on mailbox 3
      for (int i = 0; i < WORDS; i++) begin
        logic [1:0] resp;
        logic [63:0] want;
        want = host_word(2, i);
        do begin
          reg_write(MBOX_TX_HI, want[63:32]);
          u_host.write(MBOX_DATA + REG_AW'(8 * (4 * HOST_PART + 2)), want[31:0], resp);
        end while (resp != AXI_OKAY);
        host_receive(4 * HOST_PART + 3, word, 20000);
        if (word != {8'(TO_HOST), 8'd3, 48'(i)}) begin
          fail($sformatf("host receives %h, expected word %0d of tile %0d", word, i, TO_HOST));
        end
      end
      tile_mask = '1;
      wait_tohost();
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // A nearly full mailbox, back-to-back sends and a slow receiver, while
    // another partition runs barriers
    static task automatic test_sync_mbox_backpressure();
      localparam int WORDS = 48;
      localparam int HALF  = N_TILES / 2;
      longint unsigned cycles;
      longint unsigned base[N_TILES];
      longint unsigned during[N_TILES];
      begin_part_test("top_reconfig");
      part_define(0, 1'b1, NODES_LOG2 - 1, bank_run(0, HALF), tile_run(0, HALF));
      part_define(1, 1'b1, NODES_LOG2 - 1, bank_run(HALF, HALF), tile_run(HALF, HALF));
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, t < HALF ? MODE_IDLE : MODE_BARRIER, 2, 0, 0, 1);
      end
      for (int i = 0; i < 6; i++) host_send(0, host_word(0, i) >> 32, 32'(i));
      set_role(0, MODE_SEND, 0, WORDS);
      set_role(1, MODE_RECEIVE, 0, WORDS + 6, 300);
      start_roles(tile_run(HALF, HALF));
      wait_progress(tile_run(HALF, HALF), 10, 100000, "barriers before the mailbox traffic");
      gap_begin();
      repeat (3000) @(posedge clk);
      gap_end(base);

      // The window opens once both mailbox tiles run, so that their program
      // start is left out of it
      start_roles(tile_run(0, 2));
      wait_progress(tile_run(0, 2), 0, 100000, "mailbox tiles start");
      if (progress(0) >= WORDS || progress(1) > 2) fail("mailbox traffic over before the window");
      mbox_fill_max = 0;
      gap_begin();
      wait_progress(N_TILES'(2), WORDS + 5, 400000, "slow receiver");
      gap_end(during);
      $display("tb: mailbox holds up to %0d words in the window", mbox_fill_max);
      if (mbox_fill_max < MBOX_WORDS) fail("mailbox never full while the window is open");
      for (int t = HALF; t < N_TILES; t++) begin
        $display("tb: barrier tile %0d longest gap %0d cycles, %0d before", t, during[t], base[t]);
        if (during[t] > base[t] + STALL_MARGIN) begin
          fail($sformatf("barrier tile %0d stalls %0d cycles, %0d before", t, during[t], base[t]));
        end
      end
      stop_barrier_loop(tile_run(HALF, HALF));
      stop_roles();
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // Partitions use barrier 0 and mailbox 0 side by side, with the error
    // cases. At 4x4 the last tile of P1 belongs to no partition. At 2x2 the
    // one tile of P0 takes the error cases in place of its barriers.
    static task automatic test_sync_cross_partition();
      localparam int WORDS     = 16;
      localparam int SENDER    = P1_FIRST;
      localparam int FAULTER   = QUARTER > 1 ? P1_FIRST + 1 : 0;
      localparam int LATE      = P2_FIRST + QUARTER;
      longint unsigned    cycles;
      logic [63:0]        word;
      logic [N_TILES-1:0] p0_barrier;
      logic [N_TILES-1:0] p1_members;
      logic [N_TILES-1:0] early;
      logic [N_TILES-1:0] late;
      p0_barrier = P0_TILES & ~tile_bit(FAULTER);
      p1_members = QUARTER > 1 ? P1_TILES & ~tile_bit(P2_FIRST - 1) : P1_TILES;
      early      = tile_run(P2_FIRST, QUARTER);
      late       = tile_run(LATE, QUARTER);
      begin_part_test("top_reconfig");
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P0_TILES);
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), p1_members);
      part_define(2, 1'b1, QUARTER_LOG2 + 1, bank_run(P2_FIRST, 2 * QUARTER), P2_TILES);
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      for (int t = 0; t < N_TILES; t++) begin
        if (p0_barrier[t]) set_role(t, MODE_BARRIER, 0, BARRIER_ROUNDS, 0, 1);
        if (early[t]) set_role(t, MODE_BARRIER, 0, BARRIER_ROUNDS, 25, 1);
      end
      set_role(SENDER, MODE_SEND, 0, WORDS);
      set_role(LATE, MODE_RECEIVE, 0, WORDS);
      set_role(FAULTER, MODE_FAULTS);
      start_roles(P0_TILES | tile_bit(SENDER) | tile_bit(FAULTER) | early | tile_bit(LATE));

      // The late half of P2 never arrives at barrier 0, yet P0 completes
      // without it, and host words for P2 mailbox 0 never reach P1
      for (int i = 0; i < WORDS; i++) host_send_wait(8, host_word(0, i) >> 32, 32'(i));
      if (p0_barrier != '0) begin
        wait_progress(p0_barrier, BARRIER_ROUNDS - 1, 200000, "P0 barriers");
      end
      repeat (2000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (early[t] && progress(t) != 0) begin
          fail($sformatf("P2 tile %0d passes a barrier without its late half", t));
        end
      end
      for (int i = 0; i < WORDS; i++) begin
        host_receive(4, word, 20000);
        if (word != {8'(SENDER), 8'd0, 48'(i)}) fail($sformatf("P1 mailbox 0 gives %h", word));
      end
      wait (u_dram.tohost_seen[FAULTER]);
      if (role_word(FAULTER, R_RESULT) != 5) begin
        fail($sformatf("tile %0d saw %0d faults", FAULTER, role_word(FAULTER, R_RESULT)));
      end

      // The late half arrives at last and P2 completes its rounds
      wait (u_dram.tohost_seen[LATE]);
      for (int t = LATE; t < N_TILES; t++) set_role(t, MODE_BARRIER, 0, BARRIER_ROUNDS, 0, 1);
      restart_role(LATE);
      start_roles(late & ~tile_bit(LATE));
      tile_mask = 64'(P0_TILES | tile_bit(SENDER) | tile_bit(FAULTER) | P2_TILES);
      wait_tohost();
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // A tile that ended its program loops at its exit, so it is halted first
    static task automatic restart_role(int tile);
      u_dram.tohost_seen[tile] = 1'b0;
      tile_action(tile, TCTRL_HALT, AXI_OKAY, "HALT before a restart");
      wait_status(tile, 32'h3, 4000, "halted before a restart");
      start_tile(tile, 64'(TILE_ADDR_DRAM));
      running[tile] = 1'b1;
    endtask

    // Random layout: each partition runs barriers on all members, or
    // mailbox pairs, and the host sends and takes back words of mailbox 3
    static task automatic test_sync_random();
      longint unsigned    cycles;
      logic [N_TILES-1:0] part_tiles[4];
      int                 parts;
      int                 next_tile;
      int                 host_words[4];
      logic [63:0]        word;
      begin_part_test("top_reconfig");
      parts     = 2 + $urandom_range((N_TILES >= 8 ? 4 : N_TILES / 2) - 2);
      next_tile = 0;
      for (int p = 0; p < parts; p++) begin
        int tiles;
        tiles = (p == parts - 1) ? N_TILES - next_tile : 2 + $urandom_range(N_TILES / parts - 2);
        part_tiles[p] = tile_run(next_tile, tiles);
        part_define(p, 1'b1, 0, 64'(p), part_tiles[p]);
        next_tile += tiles;
      end
      for (int p = parts; p < 4; p++) part_tiles[p] = '0;
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      for (int p = 0; p < parts; p++) begin
        int members[$];
        for (int t = 0; t < N_TILES; t++) if (part_tiles[p][t]) members.push_back(t);
        if ($urandom_range(1)) begin
          int barrier;
          int rounds;
          barrier = $urandom_range(3);
          rounds  = 4 + $urandom_range(12);
          foreach (members[i]) set_role(members[i], MODE_BARRIER, barrier, rounds,
                                        $urandom_range(60), 1);
        end else begin
          for (int i = 0; i + 1 < members.size(); i += 2) begin
            int words;
            int mbox;
            words = 4 + $urandom_range(28);
            mbox  = (i / 2) % 3;
            set_role(members[i], MODE_SEND, mbox, words, $urandom_range(40));
            set_role(members[i+1], MODE_RECEIVE, mbox, words, $urandom_range(80));
            if (mbox != (i / 2)) break;
          end
        end
        host_words[p] = 1 + $urandom_range(MBOX_WORDS - 1);
      end
      start_roles('1);
      for (int p = 0; p < parts; p++) begin
        for (int i = 0; i < host_words[p]; i++) host_send(4 * p + 3, 32'hC0DE_0000 | 32'(p),
                                                          32'(i));
      end
      for (int p = 0; p < parts; p++) begin
        for (int i = 0; i < host_words[p]; i++) begin
          host_receive(4 * p + 3, word, 20000);
          if (word != {32'hC0DE_0000 | 32'(p), 32'(i)}) begin
            fail($sformatf("host receives %h from partition %0d mailbox 3", word, p));
          end
        end
      end
      tile_mask = '1;
      wait_tohost();
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // =========================================================================
    // Barriers across commits
    // =========================================================================
    // The members of P2 but its last park at barrier 0 while the last tile
    // runs traffic. The commit moves the last tile to P1, so the barrier
    // completes at the switch and not before.
    static task automatic test_sync_barrier_leave();
      longint unsigned    cycles;
      logic [N_TILES-1:0] parked;
      parked = P2_TILES & ~tile_bit(LAST_TILE);
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, parked[t] ? MODE_BARRIER : MODE_CHECKED, 0, 1);
      set_role(LAST_TILE, MODE_FREE);
      start_roles('1);
      repeat (4000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t] && progress(t) != 0) begin
          fail($sformatf("tile %0d passes barrier 0 without tile %0d", t, LAST_TILE));
        end
      end
      part_members(2, parked);
      part_members(1, P1_TILES | tile_bit(LAST_TILE));
      commit_watched(PRES_OK, P0_TILES | P1_TILES, cycles);
      wait_progress(parked, 0, 20000, "barrier after the leave");
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t] && role_word(t, R_RESULT) != 1) begin
          fail($sformatf("tile %0d barrier returns %0d", t, role_word(t, R_RESULT)));
        end
      end
      stop_roles();
      finish_part_test();
    endtask

    // The last tile of P1 joins P2 while barrier 0 has no arrivals, and the
    // tile below it joins while the other members but the first joiner wait
    // at barrier 1. Neither barrier completes without the new member.
    static task automatic test_join_barrier();
      localparam int FIRST_JOINER  = P2_FIRST - 1;
      localparam int SECOND_JOINER = P2_FIRST - 2;
      longint unsigned    cycles;
      logic [N_TILES-1:0] members;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      members = P2_TILES | tile_bit(FIRST_JOINER);
      part_members(2, members);
      part_members(1, P1_TILES & ~tile_bit(FIRST_JOINER));
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) if (P2_TILES[t]) set_role(t, MODE_BARRIER, 0, 1);
      start_roles(P2_TILES);
      repeat (4000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (P2_TILES[t] && progress(t) != 0) fail("barrier 0 completes without the first joiner");
      end
      set_role(FIRST_JOINER, MODE_BARRIER, 0, 1);
      start_roles(tile_bit(FIRST_JOINER));
      wait_progress(members, 0, 20000, "barrier 0 with the first joiner");

      // Every member but the first joiner waits at barrier 1 when the second
      // joiner comes in, so the first joiner's arrival must not complete it
      for (int t = 0; t < N_TILES; t++) begin
        if (members[t] && t != FIRST_JOINER) begin
          set_role(t, MODE_BARRIER, 1, 1);
          restart_role(t);
        end
      end
      repeat (2000) @(posedge clk);
      part_members(2, members | tile_bit(SECOND_JOINER));
      part_members(0, P0_TILES & ~tile_bit(SECOND_JOINER));
      part_members(1, P1_TILES & ~tile_bit(FIRST_JOINER) & ~tile_bit(SECOND_JOINER));
      commit(PRES_OK, cycles);
      set_role(FIRST_JOINER, MODE_BARRIER, 1, 1);
      restart_role(FIRST_JOINER);
      repeat (3000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (members[t] && progress(t) != 0) fail("barrier 1 completes without the second joiner");
      end
      set_role(SECOND_JOINER, MODE_BARRIER, 1, 1);
      start_roles(tile_bit(SECOND_JOINER));
      members |= tile_bit(SECOND_JOINER);
      wait_progress(members, 0, 20000, "barrier 1 with the second joiner");
      tile_mask = 64'(members);
      wait_tohost();
      finish_part_test();
    endtask

    // The members of P2 but its last park at barrier 0 and the last has not
    // started. A bank change of P2 drains them by retry within a short drain
    // timeout, or a reset of a parked tile does.
    static task automatic test_drain_barrier(bit reset_parked);
      localparam int RESET_TILE = LAST_TILE - 1;
      longint unsigned    cycles;
      logic [N_TILES-1:0] parked;
      parked = P2_TILES & ~tile_bit(LAST_TILE);
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, P2_TILES[t] ? MODE_BARRIER : MODE_CHECKED, 0, 1);
      end
      start_roles(~tile_bit(LAST_TILE));
      repeat (3000) @(posedge clk);
      reg_write(REG_DRAIN_TIMEOUT, 32'd1000);
      if (reset_parked) begin
        tile_config(RESET_TILE, PWR_ON, 1'b0, 1'b1);
      end else begin
        p2_shrink();
      end
      commit_watched(PRES_OK, P0_TILES | P1_TILES, cycles);
      if (model_ref.n_sync_retry == 0) fail("no parked arrival was answered with retry");
      if (reset_parked) begin
        running[RESET_TILE] = 1'b0;
        start_roles(tile_bit(RESET_TILE));
      end
      repeat (2000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t] && progress(t) != 0) fail($sformatf("barrier completes without tile %0d",
                                                        LAST_TILE));
      end
      start_roles(tile_bit(LAST_TILE));
      wait_progress(P2_TILES, 0, 20000, "barrier after the drain");
      stop_roles();
      finish_part_test();
    endtask

    // A leave races a late arrival: the last tile moves out of P2 and back
    // while every member of P2 loops on barrier 0
    static task automatic test_leave_race();
      longint unsigned cycles;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, P2_TILES[t] ? MODE_BARRIER : MODE_CHECKED, 0, 0);
      end
      start_roles('1);
      wait_progress(P2_TILES, 10, 50000, "barrier loop");
      for (int round = 0; round < 8; round++) begin
        repeat ($urandom_range(200)) @(posedge clk);
        part_members(2, P2_TILES & ~tile_bit(LAST_TILE));
        part_members(1, P1_TILES | tile_bit(LAST_TILE));
        commit(PRES_OK, cycles);
        repeat ($urandom_range(200)) @(posedge clk);
        part_members(2, P2_TILES);
        part_members(1, P1_TILES);
        commit(PRES_OK, cycles);
      end
      expect_progress(P2_TILES, 20000, "barrier loop after the moves");
      $display("tb: %0d sync retries, %0d generations", model_ref.n_sync_retry,
               model_ref.n_generations);
      stop_barrier_loop(P2_TILES);
      stop_roles();
      finish_part_test();
    endtask

    // A drain timeout while the members of P2 but its last are parked at
    // barrier 0: the abort returns them to the barrier and it completes once
    // the last tile arrives
    static task automatic test_drain_timeout_barrier();
      longint unsigned    cycles;
      logic [N_TILES-1:0] parked;
      parked = P2_TILES & ~tile_bit(LAST_TILE);
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, parked[t] ? MODE_BARRIER : MODE_CHECKED, 0, 1);
      set_role(LAST_TILE, MODE_DRAM);
      start_roles('1);
      repeat (3000) @(posedge clk);
      reg_write(REG_DRAIN_TIMEOUT, 32'd300);
      p2_shrink();
      axi_stall_start(2000);
      repeat (50) @(posedge clk);
      commit(PRES_DRAIN_TIMEOUT, cycles);
      wait (!axi_stalled);
      repeat (2000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t] && progress(t) != 0) fail($sformatf("barrier completes without tile %0d",
                                                        LAST_TILE));
      end
      // The role changes once the DRAM loop has ended, because the loop
      // still writes its progress word until it sees the stop
      u_dram.poke64(role_addr(LAST_TILE, R_STOP), 64'd1);
      wait (u_dram.tohost_seen[LAST_TILE]);
      set_role(LAST_TILE, MODE_BARRIER, 0, 1);
      restart_role(LAST_TILE);
      wait_progress(P2_TILES, 0, 20000, "barrier after the abort");
      for (int t = 0; t < N_TILES; t++) begin
        if (P2_TILES[t] && role_word(t, R_RESULT) != 1) begin
          fail($sformatf("tile %0d barrier returns %0d", t, role_word(t, R_RESULT)));
        end
      end
      stop_roles();
      finish_part_test();
    endtask

    // Ends an open barrier loop of the tiles of mask at one common generation
    // and waits until every loop has returned there. Result minus progress is
    // fixed while a tile stays in its partition. STOP must not be written
    // before the loops have returned, because a tile that reads a count of 0
    // and then STOP leaves early and strands the others at the barrier.
    static task automatic stop_barrier_loop(logic [N_TILES-1:0] mask);
      longint          offset[N_TILES];
      longint          target;
      longint unsigned start;
      bit              done;
      for (int t = 0; t < N_TILES; t++) begin
        if (!mask[t]) continue;
        forever begin
          longint first;
          first = longint'(role_word(t, R_RESULT)) - longint'(progress(t));
          repeat (40) @(posedge clk);
          offset[t] = longint'(role_word(t, R_RESULT)) - longint'(progress(t));
          if (offset[t] == first) break;
        end
      end

      // Target taken and counts written in one time step
      target = 0;
      for (int t = 0; t < N_TILES; t++) begin
        if (mask[t] && longint'(role_word(t, R_RESULT)) > target) begin
          target = longint'(role_word(t, R_RESULT));
        end
      end
      target += 4;
      for (int t = 0; t < N_TILES; t++) begin
        if (mask[t]) u_dram.poke64(role_addr(t, R_COUNT), 64'(target - offset[t]));
      end

      start = cycle;
      do begin
        repeat (32) @(posedge clk);
        done = 1'b1;
        for (int t = 0; t < N_TILES; t++) begin
          if (mask[t] && longint'(progress(t)) != target - offset[t]) done = 1'b0;
        end
      end while (!done && cycle - start < 100000);
      for (int t = 0; t < N_TILES; t++) begin
        if (mask[t] && longint'(role_word(t, R_RESULT)) != target) begin
          fail($sformatf("tile %0d leaves its barrier loop at generation %0d, expected %0d", t,
                         role_word(t, R_RESULT), target));
        end
      end
    endtask

    // =========================================================================
    // Random tables under traffic
    // =========================================================================

    static function automatic table_t random_table(int active_pwr[N_TILES]);
      table_t tbl;
      int     order[N_TILES];
      int     next_bank;
      tbl.parts = 2 + $urandom_range(N_PARTS > 4 ? 2 : N_PARTS - 2);
      foreach (order[i]) order[i] = i;
      order.shuffle();
      next_bank = 0;
      for (int p = 0; p < 8; p++) begin
        tbl.members[p]   = '0;
        tbl.bank_log2[p] = 0;
        tbl.banks[p]     = '0;
      end
      for (int p = 0; p < tbl.parts; p++) begin
        int log2;
        log2 = $urandom_range(2);

        // Leave at least one bank for every later partition
        while (log2 > 0 && next_bank + (1 << log2) + (tbl.parts - 1 - p) > N_TILES) log2--;
        tbl.bank_log2[p] = log2;
        for (int i = 0; i < (1 << log2); i++) tbl.banks[p][4*i+:4] = 4'(order[next_bank+i]);
        next_bank += 1 << log2;
      end
      for (int t = 0; t < N_TILES; t++) begin
        int choice;
        int part;

        // The index is drawn apart, because Verilator evaluates a random
        // index of a bit-select target twice and moves bits between entries
        part = $urandom_range(tbl.parts - 1);
        tbl.members[part][t] = 1'b1;
        choice     = $urandom_range(19);
        tbl.pwr[t] = choice < 16 ? PWR_ON : (choice < 18 ? PWR_CLOCK : PWR_POWER);
        tbl.reset[t] = tbl.pwr[t] == PWR_ON && active_pwr[t] == PWR_ON && $urandom_range(19) == 0;
      end
      return tbl;
    endfunction

    static task automatic write_table(table_t tbl);
      logic [N_TILES-1:0] listed;
      listed = '0;
      for (int p = 0; p < int'(n_partitions(N_TILES)); p++) begin
        if (p < tbl.parts) begin
          $display("tb: table P%0d banks %h (log2 %0d) members %h", p, tbl.banks[p],
                   tbl.bank_log2[p], tbl.members[p]);
          for (int i = 0; i < (1 << tbl.bank_log2[p]); i++) begin
            if (listed[tbl.banks[p][4*i+:4]]) begin
              fail($sformatf("random table lists bank %0d twice", tbl.banks[p][4*i+:4]));
            end
            listed[tbl.banks[p][4*i+:4]] = 1'b1;
          end
        end
        part_define(p, p < tbl.parts, tbl.bank_log2[p], tbl.banks[p], tbl.members[p]);
      end
      for (int t = 0; t < N_TILES; t++) tile_config(t, tbl.pwr[t], 1'b0, tbl.reset[t]);
    endtask

    // One rule broken on top of a valid table
    static task automatic break_table(table_t tbl);
      int rule;
      rule = $urandom_range(5);

      // A P1 holding every tile leaves no tile to add twice
      if (rule == 5 && tbl.members[1] == '1) rule = 4;
      case (rule)
        0: part_define(1, 1'b1, tbl.bank_log2[1], {tbl.banks[1][63:4], tbl.banks[0][3:0]},
                       tbl.members[1]);
        1: part_define(0, 1'b1, NODES_LOG2 + 1, tbl.banks[0], tbl.members[0]);
        2: part_define(N_PARTS - 1, 1'b0, 0, '0, N_TILES'(1) << $urandom_range(N_TILES - 1));
        3: part_define(0, 1'b1, tbl.bank_log2[0], tbl.banks[0], tbl.members[0], 1'b1, 40'h40, 31);
        4: tile_config($urandom_range(N_TILES - 1), 3);
        default: begin
          int outside;
          outside = 0;
          while (tbl.members[1][outside] && outside < N_TILES - 1) outside++;
          part_define(1, 1'b1, tbl.bank_log2[1], tbl.banks[1],
                      tbl.members[1] | (N_TILES'(1) << outside));
        end
      endcase
    endtask

    static task automatic test_top_reconfig_random();
      localparam int COMMITS = 12;
      longint unsigned cycles;
      int              active_pwr[N_TILES];
      table_t          tbl;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        active_pwr[t] = PWR_ON;
        set_role(t, MODE_FREE);
      end
      start_roles('1);
      wait_progress('1, 10, 100000, "start");
      for (int i = 0; i < COMMITS; i++) begin
        bit broken;
        repeat (500 + $urandom_range(1500)) @(posedge clk);
        tbl = random_table(active_pwr);
        write_table(tbl);
        broken = $urandom_range(9) < 3;
        if (broken) begin
          break_table(tbl);
          commit(PRES_INVALID, cycles);
          continue;
        end
        commit(PRES_OK, cycles);

        // Reset and powered-up tiles come back halted and are started again
        for (int t = 0; t < N_TILES; t++) begin
          if (tbl.reset[t] || (active_pwr[t] == PWR_POWER && tbl.pwr[t] == PWR_ON)) begin
            set_role(t, MODE_FREE);
            start_roles(N_TILES'(1) << t);
          end else if (tbl.pwr[t] == PWR_POWER) begin
            running[t] = 1'b0;
          end
          active_pwr[t] = tbl.pwr[t];
        end
      end

      // Back to the layout with every tile on, then every tile stops. The
      // partitions above P2 are cleared first, because layout_three leaves
      // them as the last random table wrote them.
      for (int p = 3; p < int'(N_PARTS); p++) part_define(p, 1'b0, 0, '0, '0);
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        if (active_pwr[t] == PWR_POWER) begin
          set_role(t, MODE_FREE);
          start_roles(N_TILES'(1) << t);
        end
      end
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Vector corner case and the move target
    // =========================================================================
    // A move lands while the first tile of P1 has at least 16 indexed-store
    // writes in flight. A tile alone on its own bank peaks at 8 writes in
    // flight, so P1 takes one far bank and its other tiles stream loads from
    // it, which holds up the acknowledges of the stores.
    static task automatic test_top_move_vec_store();
      localparam int VECTOR_TILE = P1_FIRST;
      localparam int SHARED_BANK = P2_FIRST;
      localparam int MODE_STORE  = 0;
      localparam int MODE_LOAD   = 1;
      localparam int MOVE_ATTEMPTS = 4;
      logic [N_TILES-1:0] p1_tiles;
      longint unsigned    cycles;
      longint unsigned    start;
      logic [31:0]        status;
      p1_tiles = ~P0_TILES;
      begin_part_test("top_move_vec_store");
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P0_TILES);
      part_define(1, 1'b1, 0, bank_run(SHARED_BANK, 1), p1_tiles);
      part_define(2, 1'b0, 0, '0, '0);
      for (int t = 0; t < N_TILES; t++) tile_config(t, PWR_ON);
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, t == VECTOR_TILE ? MODE_STORE : MODE_LOAD);
      start_roles(p1_tiles);
      wait_progress(p1_tiles, 4, 100000, "vector stores and loads");

      // Port-level view of the stores before the move
      vport_clear();
      vport_tile = VECTOR_TILE;
      repeat (5000) @(posedge clk);
      $display("tb: vector port of tile %0d in 5000 cycles: %0d requests, %0d of them writes",
               VECTOR_TILE, vport_requests, vport_writes);
      $display("tb: %0d responses, %0d cycles refused, %0d cycles busy, peak %0d in flight",
               vport_responses, vport_refused, vport_active, vport_peak);
      $display("tb: mean latency %0.1f cycles",
               real'(vport_latency_sum) / real'(vport_responses == 0 ? 1 : vport_responses));

      // COMMIT written as soon as 16 writes are open. The unit holds at most
      // 16, so the count can drop to 15 before the write is accepted; the
      // tile then moves back and the move is tried again.
      for (int attempt = 1; attempt <= MOVE_ATTEMPTS; attempt++) begin
        part_members(0, P0_TILES | tile_bit(VECTOR_TILE));
        part_members(1, p1_tiles & ~tile_bit(VECTOR_TILE));
        reg_write(REG_IRQ_STATUS, 32'h3);
        commit_open = -1;
        vport_tile  = VECTOR_TILE;
        start       = cycle;
        while (model_ref.outstanding(VECTOR_TILE, jv_ref_pkg::PORT_VLSU) < 16
               && cycle - start < 100000) begin
          @(posedge clk);
        end
        reg_write(REG_COMMIT, 32'h1);
        vport_tile = -1;
        $display("tb: COMMIT written with %0d vector writes of tile %0d in flight", commit_open,
                 VECTOR_TILE);
        start = cycle;
        while (!irq_o && cycle - start < COMMIT_LIMIT) @(posedge clk);
        repeat (4) @(posedge clk);
        read_status(status);
        if (status[0] || status[6:4] != 3'(PRES_OK)) begin
          fail($sformatf("PART_STATUS %h after the move", status));
        end
        if (commit_open >= 16 || attempt == MOVE_ATTEMPTS) break;
        part_members(0, P0_TILES);
        part_members(1, p1_tiles);
        commit(PRES_OK, cycles);
        expect_progress(p1_tiles, 50000, "vector stores after the move back");
      end
      if (commit_open < 16) fail($sformatf("COMMIT written with %0d vector writes in flight",
                                           commit_open));
      reg_write(REG_IRQ_STATUS, 32'h3);
      expect_progress(p1_tiles, 50000, "vector stores after the move");
      stop_roles();
      finish_part_test();
    endtask

    // Throughput of P2's FIR stream over one window, with and without a move
    // of four tiles from P1 to P0 inside it

    static task automatic perf_run(bit with_move, output longint unsigned blocks,
                                   output longint unsigned move_cycles);
      logic [63:0] earlier[N_TILES];
      begin_part_test("top_perf_move");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        u_dram.poke64(role_addr(t, R_MODE), t >= 8 ? PERF_FIR : (t >= 4 ? PERF_FREE : 64'd0));
        u_dram.poke64(role_addr(t, R_STOP), 64'd0);
        u_dram.poke64(role_addr(t, R_PROGRESS), 64'd0);
      end
      start_roles(tile_run(4, 12));
      wait_progress(tile_run(8, 8), 2, 200000, "FIR start");
      for (int t = 0; t < N_TILES; t++) earlier[t] = progress(t);
      move_cycles = 0;
      fork
        repeat (PERF_WINDOW) @(posedge clk);
        if (with_move) begin
          repeat (PERF_WINDOW / 4) @(posedge clk);
          part_members(0, tile_run(0, 8));
          part_members(1, '0);
          commit(PRES_OK, move_cycles);
        end
      join
      blocks = 0;
      for (int t = 8; t < N_TILES; t++) blocks += progress(t) - earlier[t];
      $display("tb: %0d FIR blocks in the window, move %0d cycles", blocks, move_cycles);
      stop_roles();
    endtask

    static task automatic test_top_perf_move();
      longint unsigned base_blocks;
      longint unsigned move_blocks;
      longint unsigned move_cycles;
      longint unsigned unused;
      perf_run(1'b0, base_blocks, unused);
      $display("tb: FIGURE fir_blocks %0d without the move", base_blocks);
      apply_reset(8);
      perf_run(1'b1, move_blocks, move_cycles);
      $display("tb: FIGURE move_cycles %0d limit %0d", move_cycles, MOVE_LIMIT);
      $display("tb: FIGURE fir_blocks %0d without the move, %0d with it, loss limit %0d%%",
               base_blocks, move_blocks, PERF_LOSS_PCT);
      if (move_cycles == 0 || move_cycles > MOVE_LIMIT) begin
        fail($sformatf("move of four tiles took %0d cycles", move_cycles));
      end
      if (base_blocks == 0 || move_blocks * 100 < base_blocks * (100 - PERF_LOSS_PCT)) begin
        fail($sformatf("FIR throughput %0d blocks with the move against %0d without", move_blocks,
                       base_blocks));
      end
      finish_part_test();
    endtask

    // DMA partition layout, as layout_three writes it
    static task automatic dma_layout();
      layout_three();
      dma_part_banks[0] = bank_run(0, QUARTER);
      dma_part_log2[0]  = QUARTER_LOG2;
      dma_part_banks[1] = bank_run(P1_FIRST, QUARTER);
      dma_part_log2[1]  = QUARTER_LOG2;
      dma_part_banks[2] = bank_run(P2_FIRST, 2 * QUARTER);
      dma_part_log2[2]  = QUARTER_LOG2 + 1;
    endtask

    `include "dv/top/tb_dma_tasks.svh"
  endclass

  // ==========================================================================
  // Test processes
  // ==========================================================================
  // Every named test runs in a process of its own. Verilator inlines each
  // task at its call site, and one process holding every test made its
  // front end take tens of minutes.
  bit dispatched;
  bit test_done;
  bit named;

  initial begin
    wait (dispatched);
    if (test_name == "axil_regs") begin
      test_axil_regs();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "reset_array") begin
      test_reset_array();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "latency_far_bank") begin
      test_latency_far_bank();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "isa_icache") begin
      test_isa_icache();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "tile_ctrl") begin
      test_tile_ctrl();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "tile_reset") begin
      test_tile_reset();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_vec_tile_reset") begin
      test_top_vec_tile_reset();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_move_one") begin
      sys_tests::test_top_move(P1_FIRST, 1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_move_four") begin
      sys_tests::test_top_move(P1_FIRST, QUARTER);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_bank_change") begin
      sys_tests::test_top_bank_change();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_amo_bank_reassign") begin
      sys_tests::test_top_amo_bank_reassign();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_clock_gate") begin
      sys_tests::test_top_clock_gate();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_power_gate") begin
      sys_tests::test_top_power_gate();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_drain_timeout") begin
      sys_tests::test_top_drain_timeout(1'b0);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_host_abort") begin
      sys_tests::test_top_drain_timeout(1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "partctrl_pwrup_timeout") begin
      sys_tests::test_pwrup_timeout();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_commit_invalid") begin
      sys_tests::test_top_commit_invalid();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_commit_busy") begin
      sys_tests::test_top_commit_busy();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_tile_reset_traffic") begin
      sys_tests::test_top_tile_reset_traffic();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "partctrl_gated_move") begin
      sys_tests::test_gated_move();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_reset_dma") begin
      sys_tests::test_top_reset_dma();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_reset_mid_commit") begin
      sys_tests::test_top_reset_mid_commit();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_rsp_during_gate") begin
      sys_tests::test_top_rsp_during_gate();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_reconfig_random") begin
      sys_tests::test_top_reconfig_random();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_move_vec_store") begin
      sys_tests::test_top_move_vec_store();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_perf_move") begin
      sys_tests::test_top_perf_move();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "partctrl_abort_gated") begin
      sys_tests::test_abort_gated();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "partctrl_epoch_wrap") begin
      sys_tests::test_epoch_wrap();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "sync_barrier_sizes") begin
      sys_tests::test_sync_barrier_sizes();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "sync_mbox") begin
      sys_tests::test_sync_mbox();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "sync_mbox_backpressure") begin
      sys_tests::test_sync_mbox_backpressure();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "sync_cross_partition") begin
      sys_tests::test_sync_cross_partition();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "sync_random") begin
      sys_tests::test_sync_random();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "sync_barrier_leave") begin
      sys_tests::test_sync_barrier_leave();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "partctrl_join_barrier") begin
      sys_tests::test_join_barrier();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "partctrl_drain_barrier") begin
      sys_tests::test_drain_barrier(1'b0);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_reset_parked") begin
      sys_tests::test_drain_barrier(1'b1);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "partctrl_leave_race") begin
      sys_tests::test_leave_race();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_drain_timeout_barrier") begin
      sys_tests::test_drain_timeout_barrier();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "dma_basic") begin
      sys_tests::test_dma_basic();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "dma_concurrent") begin
      sys_tests::test_dma_concurrent();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "dma_bounds") begin
      sys_tests::test_dma_bounds();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "dma_axi_error") begin
      sys_tests::test_dma_axi_error();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "dma_backpressure") begin
      sys_tests::test_dma_backpressure();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "dma_commit_other") begin
      sys_tests::test_dma_commit_other();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "axil_map_random") begin
      sys_tests::test_axil_map_random();
      test_done = 1'b1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    // A falling edge at time zero, before the first clock edge, clears the
    // power-up state of the reset synchronizer
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (8) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk);
    $display("tb: test %s, program %s, tiles %h, seed %0d", test_name, program_name, tile_mask,
             seed);

    dispatched = 1'b1;
    named = test_name inside {"axil_regs", "reset_array", "latency_far_bank", "isa_icache",
                             "tile_ctrl", "tile_reset", "top_vec_tile_reset"};
    named = named || (test_name inside {"top_move_one", "top_move_four", "top_bank_change",
                                        "top_amo_bank_reassign", "top_clock_gate",
                                        "top_power_gate", "top_drain_timeout", "top_host_abort",
                                        "partctrl_pwrup_timeout", "top_commit_invalid",
                                        "top_commit_busy", "top_tile_reset_traffic",
                                        "top_reset_mid_commit", "top_rsp_during_gate",
                                        "partctrl_gated_move", "top_reset_dma",
                                        "top_reconfig_random", "top_move_vec_store",
                                        "top_perf_move", "partctrl_abort_gated",
                                        "partctrl_epoch_wrap", "sync_barrier_sizes", "sync_mbox",
                                        "sync_mbox_backpressure", "sync_cross_partition",
                                        "sync_random", "sync_barrier_leave",
                                        "partctrl_join_barrier", "partctrl_drain_barrier",
                                        "top_reset_parked", "partctrl_leave_race",
                                        "top_drain_timeout_barrier", "dma_basic", "dma_concurrent",
                                        "dma_bounds", "dma_axi_error", "dma_backpressure",
                                        "dma_commit_other", "axil_map_random"});
    if (!named) begin
      test_program();
      test_done = 1'b1;
    end
    wait (test_done);
    finish_test();
  end

endmodule
