// ============================================================================
// jv_ref_array_hook.sv : Reference model monitors bound to the array
// ============================================================================

// Instantiate next to the array instance named dut. Paths below resolve
// upward from this instance to that of dut.
module jv_ref_array_hook
  import jv_pkg::*;
  import jv_ref_pkg::*;
#(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4,
    parameter int unsigned ICACHE_DW = 64,
    parameter int unsigned LSU_DW    = 64,
    parameter int unsigned VLSU_DW   = 512
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned N_NODES = MESH_COLS * MESH_ROWS;

  jv_ref_model model;

  initial begin
    model = jv_ref_model::get();
    model.configure(MESH_COLS, MESH_ROWS);
  end

  // Outstanding work is abandoned by an array reset, memory is kept
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      model.array_reset();
    end
  end

  // ==========================================================================
  // Host register port
  // ==========================================================================
  jv_ref_host_mon u_host_mon (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .awvalid(dut.s_axil_awvalid),
      .awready(dut.s_axil_awready),
      .awaddr (dut.s_axil_awaddr),
      .wvalid (dut.s_axil_wvalid),
      .wready (dut.s_axil_wready),
      .wdata  (dut.s_axil_wdata),
      .wstrb  (dut.s_axil_wstrb),
      .bvalid (dut.s_axil_bvalid),
      .bready (dut.s_axil_bready),
      .bresp  (dut.s_axil_bresp),
      .arvalid(dut.s_axil_arvalid),
      .arready(dut.s_axil_arready),
      .araddr (dut.s_axil_araddr),
      .rvalid (dut.s_axil_rvalid),
      .rready (dut.s_axil_rready),
      .rdata  (dut.s_axil_rdata),
      .rresp  (dut.s_axil_rresp)
  );

  // ==========================================================================
  // DRAM port, DMA bursts only
  // ==========================================================================
  jv_ref_axi_mon u_axi_mon (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .awvalid(dut.m_axi_awvalid),
      .awready(dut.m_axi_awready),
      .awid   (dut.m_axi_awid),
      .awaddr (dut.m_axi_awaddr),
      .wvalid (dut.m_axi_wvalid),
      .wready (dut.m_axi_wready),
      .wdata  (dut.m_axi_wdata),
      .wlast  (dut.m_axi_wlast),
      .bvalid (dut.m_axi_bvalid),
      .bready (dut.m_axi_bready),
      .bid    (dut.m_axi_bid),
      .bresp  (dut.m_axi_bresp),
      .arvalid(dut.m_axi_arvalid),
      .arready(dut.m_axi_arready),
      .arid   (dut.m_axi_arid),
      .araddr (dut.m_axi_araddr),
      .rvalid (dut.m_axi_rvalid),
      .rready (dut.m_axi_rready),
      .rid    (dut.m_axi_rid),
      .rdata  (dut.m_axi_rdata),
      .rresp  (dut.m_axi_rresp),
      .rlast  (dut.m_axi_rlast)
  );

  for (genvar n = 0; n < N_NODES; n++) begin : g_node

    // ========================================================================
    // Bank links
    // ========================================================================
    jv_ref_bank_mon #(
        .NODE(n)
    ) u_bank_mon (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_valid  (dut.g_node[n].u_node.bank_req.valid),
        .req_vc     (dut.g_node[n].u_node.bank_req.vc),
        .req_head   (dut.g_node[n].u_node.bank_req.head),
        .req_tail   (dut.g_node[n].u_node.bank_req.tail),
        .req_dst    (dut.g_node[n].u_node.bank_req.dst),
        .req_payload(dut.g_node[n].u_node.bank_req.payload),
        .rsp_valid  (dut.g_node[n].u_node.bank_rsp.valid),
        .rsp_vc     (dut.g_node[n].u_node.bank_rsp.vc),
        .rsp_head   (dut.g_node[n].u_node.bank_rsp.head),
        .rsp_tail   (dut.g_node[n].u_node.bank_rsp.tail),
        .rsp_dst    (dut.g_node[n].u_node.bank_rsp.dst),
        .rsp_payload(dut.g_node[n].u_node.bank_rsp.payload)
    );

    // ========================================================================
    // Requester ports
    // ========================================================================
    jv_ref_mem_mon #(
        .TILE  (n),
        .PORT  (PORT_ICACHE),
        .DATA_W(ICACHE_DW)
    ) u_icache_mon (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .req_valid (dut.g_node[n].u_node.u_tile.icache_mem.req_valid),
        .req_ready (dut.g_node[n].u_node.u_tile.icache_mem.req_ready),
        .req_op    (dut.g_node[n].u_node.u_tile.icache_mem.req_op),
        .req_size  (dut.g_node[n].u_node.u_tile.icache_mem.req_size),
        .req_addr  (dut.g_node[n].u_node.u_tile.icache_mem.req_addr),
        .req_wdata (dut.g_node[n].u_node.u_tile.icache_mem.req_wdata),
        .req_wmask (dut.g_node[n].u_node.u_tile.icache_mem.req_wmask),
        .rsp_valid (dut.g_node[n].u_node.u_tile.icache_mem.rsp_valid),
        .rsp_ready (dut.g_node[n].u_node.u_tile.icache_mem.rsp_ready),
        .rsp_status(dut.g_node[n].u_node.u_tile.icache_mem.rsp_status),
        .rsp_beat  (dut.g_node[n].u_node.u_tile.icache_mem.rsp_beat),
        .rsp_last  (dut.g_node[n].u_node.u_tile.icache_mem.rsp_last),
        .rsp_data  (dut.g_node[n].u_node.u_tile.icache_mem.rsp_data)
    );

    jv_ref_mem_mon #(
        .TILE  (n),
        .PORT  (PORT_LSU),
        .DATA_W(LSU_DW)
    ) u_lsu_mon (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .req_valid (dut.g_node[n].u_node.u_tile.lsu_mem.req_valid),
        .req_ready (dut.g_node[n].u_node.u_tile.lsu_mem.req_ready),
        .req_op    (dut.g_node[n].u_node.u_tile.lsu_mem.req_op),
        .req_size  (dut.g_node[n].u_node.u_tile.lsu_mem.req_size),
        .req_addr  (dut.g_node[n].u_node.u_tile.lsu_mem.req_addr),
        .req_wdata (dut.g_node[n].u_node.u_tile.lsu_mem.req_wdata),
        .req_wmask (dut.g_node[n].u_node.u_tile.lsu_mem.req_wmask),
        .rsp_valid (dut.g_node[n].u_node.u_tile.lsu_mem.rsp_valid),
        .rsp_ready (dut.g_node[n].u_node.u_tile.lsu_mem.rsp_ready),
        .rsp_status(dut.g_node[n].u_node.u_tile.lsu_mem.rsp_status),
        .rsp_beat  (dut.g_node[n].u_node.u_tile.lsu_mem.rsp_beat),
        .rsp_last  (dut.g_node[n].u_node.u_tile.lsu_mem.rsp_last),
        .rsp_data  (dut.g_node[n].u_node.u_tile.lsu_mem.rsp_data)
    );

    jv_ref_mem_mon #(
        .TILE  (n),
        .PORT  (PORT_VLSU),
        .DATA_W(VLSU_DW)
    ) u_vlsu_mon (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .req_valid (dut.g_node[n].u_node.u_tile.vlsu_mem.req_valid),
        .req_ready (dut.g_node[n].u_node.u_tile.vlsu_mem.req_ready),
        .req_op    (dut.g_node[n].u_node.u_tile.vlsu_mem.req_op),
        .req_size  (dut.g_node[n].u_node.u_tile.vlsu_mem.req_size),
        .req_addr  (dut.g_node[n].u_node.u_tile.vlsu_mem.req_addr),
        .req_wdata (dut.g_node[n].u_node.u_tile.vlsu_mem.req_wdata),
        .req_wmask (dut.g_node[n].u_node.u_tile.vlsu_mem.req_wmask),
        .rsp_valid (dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_valid),
        .rsp_ready (dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_ready),
        .rsp_status(dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_status),
        .rsp_beat  (dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_beat),
        .rsp_last  (dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_last),
        .rsp_data  (dut.g_node[n].u_node.u_tile.vlsu_mem.rsp_data)
    );
  end

endmodule
