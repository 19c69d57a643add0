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
  // Vector memory counters, with +mem_counters
  // ==========================================================================
  // Per tile, over the cycles its load-store unit is busy: remote requests
  // outstanding at the NI, requests completed, cycles the NI refused a
  // request, and cycles the oldest memory instruction waited for a unit slot
  // or for its registers. Little's law gives the loaded round trip.
  bit     mem_counters;
  longint busy_cycles[N_TILES];
  longint outst_sum  [N_TILES];
  longint completed  [N_TILES];
  longint refused    [N_TILES];
  longint slot_wait  [N_TILES];
  longint reg_wait   [N_TILES];

  for (genvar t = 0; t < N_TILES; t++) begin : g_mem_count
    always @(posedge clk) begin
      if (rst_eff && mem_counters && dut.g_node[t].u_node.u_tile.u_vec.u_vlsu.rst_ni &&
          !dut.g_node[t].u_node.u_tile.u_vec.vmem.idle) begin
        busy_cycles[t] += 1;
        outst_sum[t] += longint'(dut.g_node[t].u_node.u_tile.u_vec.u_vlsu.u_ret.outst_count);
        if (dut.g_node[t].u_node.u_tile.vlsu_mem.rsp_valid &&
            dut.g_node[t].u_node.u_tile.vlsu_mem.rsp_ready &&
            dut.g_node[t].u_node.u_tile.vlsu_mem.rsp_last) begin
          completed[t] += 1;
        end
        if (dut.g_node[t].u_node.u_tile.vlsu_mem.req_valid &&
            !dut.g_node[t].u_node.u_tile.vlsu_mem.req_ready) begin
          refused[t] += 1;
        end
        if (dut.g_node[t].u_node.u_tile.u_vec.vmem.cmd_valid &&
            !dut.g_node[t].u_node.u_tile.u_vec.vmem.cmd_ready) begin
          slot_wait[t] += 1;
        end
        if (dut.g_node[t].u_node.u_tile.u_vec.u_vseq.mem_sel_valid &&
            !dut.g_node[t].u_node.u_tile.u_vec.vmem.cmd_valid) begin
          reg_wait[t] += 1;
        end
      end
    end
  end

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
    mem_counters = $test$plusargs("mem_counters");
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
    wait_tohost_seen();
    judge_tohost();
  endtask

  task automatic wait_tohost_seen();
    bit done;
    do begin
      repeat (64) @(posedge clk);
      done = 1'b1;
      for (int t = 0; t < N_TILES; t++) begin
        if (tile_mask[t] && !u_dram.tohost_seen[t]) done = 1'b0;
      end
    end while (!done);
  endtask

  task automatic judge_tohost();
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
  localparam int unsigned FIGURE_SETTLE = 512;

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

  task automatic print_mem_counters();
    if (!mem_counters) return;
    for (int t = 0; t < N_TILES; t++) begin
      if (!tile_mask[t] || busy_cycles[t] == 0) continue;
      $display(
          "tb: counters tile %0d: %0d busy cycles, %0.1f requests outstanding, %0d completed, round trip %0.1f, NI refused %0d, slot wait %0d, register wait %0d",
          t, busy_cycles[t], real'(outst_sum[t]) / real'(busy_cycles[t]), completed[t],
          (completed[t] == 0) ? 0.0 : real'(outst_sum[t]) / real'(completed[t]), refused[t],
          slot_wait[t], reg_wait[t]);
    end
  endtask

  // Round-trip breakdown of shared-memory reads, with +bw_breakdown
  task automatic print_bw_breakdown();
    int unsigned errors;
    if (!$test$plusargs("bw_breakdown")) return;
    errors = jv_bw_mon_pkg::report(MESH_COLS, MESH_ROWS, tile_mask);
    if (errors != 0) fail($sformatf("bandwidth monitors: %0d errors", errors));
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
    gate_idle_tiles();
    start_tiles();
    wait_tohost_seen();

    // A program that misses its target exits right after publishing the
    // figure, and the posted figure stores may still be on their way to
    // DRAM, so they are given time and printed before the exit codes count
    repeat (FIGURE_SETTLE) @(posedge clk);
    print_figures();
    print_mem_counters();
    print_bw_breakdown();
    judge_tohost();
    if ($test$plusargs("axi_err_once") && u_dram.once_ranges_spent() == 0) begin
      fail("no read reached the range of +axi_err_once");
    end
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

  // Action registers read as zero and a write of PART_STATUS is ignored. A
  // read and a write presented together are both taken and answered.
  task automatic test_axil_access_corners();
    logic [REG_AW-1:0] actions[3] = '{REG_COMMIT, REG_SHADOW_LOAD, REG_ABORT};
    logic [31:0]       data;
    logic [31:0]       status;
    logic [1:0]        read_resp;
    logic [1:0]        write_resp;
    repeat (100) @(posedge clk);
    foreach (actions[i]) begin
      u_host.read_ok(actions[i], data);
      if (data != 0) fail($sformatf("action register %h reads %h", actions[i], data));
    end

    u_host.read_ok(REG_PART_STATUS, status);
    u_host.write_ok(REG_PART_STATUS, ~status);
    u_host.read_ok(REG_PART_STATUS, data);
    if (data != status) fail($sformatf("PART_STATUS reads %h after a write, %h before", data, status));

    // AR and AW in the same cycle
    u_host.no_delay = 1'b1;
    for (int i = 0; i < 8; i++) begin
      fork
        u_host.read(REG_IRQ_ENABLE, data, read_resp);
        u_host.write(REG_IRQ_ENABLE, 32'h0, write_resp);
      join
      if (read_resp != AXI_OKAY || write_resp != AXI_OKAY || data != 0) begin
        fail($sformatf("read and write together: read %0d data %h, write %0d", read_resp, data,
                       write_resp));
      end
    end
    u_host.no_delay = 1'b0;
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

  // Vector memory completions of every tile, and the COMMIT and interrupt
  // cycles, for the move target
  bit              perf_record = 1'b0;
  longint unsigned perf_stamps[N_TILES][$];
  longint unsigned perf_commit_at;
  longint unsigned perf_irq_at;
  int unsigned     perf_open[N_TILES];

  // Round trips at the scalar and vector memory ports, summed while recording
  longint unsigned perf_sent   [2][N_TILES][$];
  longint unsigned perf_latency[2][N_TILES];
  longint unsigned perf_replies[2][N_TILES];

  for (genvar n = 0; n < N_TILES; n++) begin : g_perf_stamp
    for (genvar port = 0; port < 2; port++) begin : g_port
      logic probe_req_valid;
      logic probe_req_ready;
      logic probe_rsp_valid;
      logic probe_rsp_ready;
      logic probe_rsp_last;

      if (port == 0) begin : g_scalar
        assign probe_req_valid = dut.g_node[n].u_node.u_tile.lsu_mem.req_valid;
        assign probe_req_ready = dut.g_node[n].u_node.u_tile.lsu_mem.req_ready;
        assign probe_rsp_valid = dut.g_node[n].u_node.u_tile.lsu_mem.rsp_valid;
        assign probe_rsp_ready = dut.g_node[n].u_node.u_tile.lsu_mem.rsp_ready;
        assign probe_rsp_last  = dut.g_node[n].u_node.u_tile.lsu_mem.rsp_last;
      end else begin : g_vector
        assign probe_req_valid = dut.g_node[n].u_node.u_tile.vlsu_mem.req_valid;
        assign probe_req_ready = dut.g_node[n].u_node.u_tile.vlsu_mem.req_ready;
        assign probe_rsp_valid = dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_valid;
        assign probe_rsp_ready = dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_ready;
        assign probe_rsp_last  = dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_last;
      end

      always @(posedge clk) begin
        if (!rst_eff) begin
          perf_sent[port][n].delete();
        end else if (tb_wait_pkg::active) begin
          if (probe_rsp_valid && probe_rsp_ready && probe_rsp_last
              && perf_sent[port][n].size() != 0) begin
            longint unsigned sent;
            sent = perf_sent[port][n].pop_front();
            if (perf_record) begin
              perf_latency[port][n] += cycle - sent;
              perf_replies[port][n]++;
              if (port == 1) perf_stamps[n].push_back(cycle);
            end
          end
          if (probe_req_valid && probe_req_ready) perf_sent[port][n].push_back(cycle);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_eff && perf_record) begin
      if (s_axil_awvalid && s_axil_awready
          && {s_axil_awaddr[REG_AW-1:2], 2'b00} == REG_COMMIT) begin
        perf_commit_at = cycle;
        for (int t = 0; t < N_TILES; t++) begin
          perf_open[t] = model_ref.outstanding(t, jv_ref_pkg::PORT_VLSU);
        end
      end
      if (irq_o && perf_irq_at < perf_commit_at) perf_irq_at = cycle;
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

  // Code images at the start of the shared window and their DRAM marks
  localparam logic [39:0] IMAGE_MARKS_AXI = HOST_ARGS_AXI + 40'h800;
  localparam logic [63:0] IMAGE_PC        = 64'h1000_0000;
  localparam int          IMAGE_A         = 1;
  localparam int          IMAGE_B         = 2;
  localparam logic [63:0] MARK_A          = 64'hAAA0;
  localparam logic [63:0] MARK_B          = 64'hBBB0;
  localparam int          IMAGE_LINES     = 4;
  localparam int          IMAGE_WORDS     = 8 * IMAGE_LINES;
  localparam logic [39:0] IMAGE_DRAM_BASE = 40'h0_8000_0000;
  localparam int          IMAGE_PASSES    = 8;
  localparam int          IMAGE_DONE      = 5;
  localparam int unsigned IMAGE_LIMIT     = 5000;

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
  localparam logic [63:0] PERF_VECTOR   = 3;
  localparam int          PERF_LOCAL    = 2000;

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

    `include "dv/top/tb_reconfig_tests.svh"
    `include "dv/top/tb_sync_tests.svh"
    `include "dv/top/tb_target_tests.svh"
    `include "dv/top/tb_dma_tests.svh"
    `include "dv/top/tb_vec_tests.svh"
    `include "dv/top/tb_vc_tests.svh"
  endclass

  // Tiles a program does not use are clock-gated before it starts. They
  // would otherwise sit halted with their clocks running, which costs the
  // simulation about as much as the tile under test.
  task automatic gate_idle_tiles();
    longint unsigned cycles;
    logic [N_TILES-1:0] idle;
    int dram_log2;
    idle = ~tile_mask[N_TILES-1:0];

    // Partition 0 with a smaller DRAM window
    if ($value$plusargs("dram_log2=%d", dram_log2)) begin
      sys_tests::part_define(0, 1'b1, NODES_LOG2, sys_tests::bank_run(0, N_TILES), '1, 1'b1,
                             40'h0, dram_log2);
    end else if (idle == '0) begin
      return;
    end
    for (int t = 0; t < N_TILES; t++) begin
      if (idle[t]) sys_tests::tile_config(t, PWR_CLOCK);
    end
    sys_tests::reg_write(REG_IRQ_ENABLE, 32'h3);
    sys_tests::commit(PRES_OK, cycles);
    sys_tests::reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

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
    if (test_name == "axil_access_corners") begin
      test_axil_access_corners();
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
    if (test_name == "top_move_icache") begin
      sys_tests::test_top_move_icache();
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
    if (test_name == "top_perf_move_vec") begin
      sys_tests::test_top_perf_move_vec();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_perf_move_banks") begin
      sys_tests::test_top_perf_move_banks();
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
    if (test_name == "sync_mbox_status") begin
      sys_tests::test_sync_mbox_status();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "sync_doorbell_irq") begin
      sys_tests::test_sync_doorbell_irq();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_reset_sync_live") begin
      sys_tests::test_top_reset_sync_live();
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

  initial begin
    wait (dispatched);
    if (test_name == "dma_read_decerr") begin
      sys_tests::test_dma_read_decerr();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name inside {"top_vec_load_behind_stores", "top_vec_masked_behind_stores"}) begin
      sys_tests::test_vec_program_peak(16);
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_vec_early_end_commit") begin
      sys_tests::test_top_vec_early_end_commit();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_move_queued_divides") begin
      sys_tests::test_top_move_queued_divides();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_move_loads_in_flight") begin
      sys_tests::test_top_move_loads_in_flight();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "top_gate_rsp_window") begin
      sys_tests::test_top_gate_rsp_window();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "vec_rate_seg_reduce_slide") begin
      sys_tests::test_vec_rate_seg_reduce_slide();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "dma_claim_no_stall") begin
      sys_tests::test_dma_claim_no_stall();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "dma_order_random") begin
      sys_tests::test_dma_order_random();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "vc_dma_claim_hang") begin
      sys_tests::test_vc_dma_claim_hang();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (dispatched);
    if (test_name == "vc_bank_reads") begin
      sys_tests::test_vc_bank_reads();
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
    named = named || (test_name inside {"sync_mbox_status", "sync_doorbell_irq",
                                        "top_reset_sync_live"});
    named = named || (test_name inside {"top_vec_load_behind_stores",
                                        "top_vec_masked_behind_stores", "top_vec_early_end_commit",
                                        "top_move_queued_divides", "top_move_loads_in_flight",
                                        "vec_rate_seg_reduce_slide", "dma_claim_no_stall",
                                        "dma_order_random"});
    named = named || (test_name inside {"axil_access_corners", "top_gate_rsp_window",
                                        "dma_read_decerr"});
    named = named || (test_name inside {"vc_dma_claim_hang", "vc_bank_reads"});
    named = named || (test_name inside {"top_perf_move_vec", "top_perf_move_banks"});
    named = named || (test_name inside {"top_move_icache"});
    if (!named) begin
      test_program();
      test_done = 1'b1;
    end
    wait (test_done);
    finish_test();
  end

endmodule
