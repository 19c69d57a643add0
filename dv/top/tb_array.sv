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

  // Address ranges that answer an AXI error, from +axi_err=<lo>:<hi>
  task automatic error_ranges_from_plusargs();
    string spec;
    logic [39:0] lo, hi;
    if ($value$plusargs("axi_err=%s", spec)) begin
      if ($sscanf(spec, "%h:%h", lo, hi) != 2) $fatal(1, "bad +axi_err=%s", spec);
      u_dram.add_error_range(lo, hi, AXI_SLVERR);
      $display("tb: AXI addresses %h to %h answer SLVERR", lo, hi);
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
    check_slverr(REG_DMA_BASE);
    check_slverr(REG_MBOX_BASE);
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
    end
  endtask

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

    case (test_name)
      "axil_regs":        test_axil_regs();
      "reset_array":      test_reset_array();
      "latency_far_bank": test_latency_far_bank();
      "isa_icache":       test_isa_icache();
      "tile_ctrl":        test_tile_ctrl();
      "tile_reset":       test_tile_reset();
      default:            test_program();
    endcase
    finish_test();
  end

endmodule
