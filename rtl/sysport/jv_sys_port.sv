// ============================================================================
// jv_sys_port.sv : System port with AXI4 manager and AXI4-Lite registers
// ============================================================================

module jv_sys_port #(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Mesh endpoint
    jv_link_if.rx req_in,
    jv_link_if.tx rsp_out,
    jv_link_if.tx req_out,
    jv_link_if.rx rsp_in,

    // AXI4 manager to DRAM
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic [jv_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic [  jv_pkg::AXI_AW-1:0] m_axi_awaddr,
    output logic [                 7:0] m_axi_awlen,
    output logic [                 2:0] m_axi_awsize,
    output logic [                 1:0] m_axi_awburst,
    output logic [                 3:0] m_axi_awcache,
    output logic [                 2:0] m_axi_awprot,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    output logic [  jv_pkg::AXI_DW-1:0] m_axi_wdata,
    output logic [jv_pkg::AXI_DW/8-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    input  logic [jv_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic [                 1:0] m_axi_bresp,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    output logic [jv_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic [  jv_pkg::AXI_AW-1:0] m_axi_araddr,
    output logic [                 7:0] m_axi_arlen,
    output logic [                 2:0] m_axi_arsize,
    output logic [                 1:0] m_axi_arburst,
    output logic [                 3:0] m_axi_arcache,
    output logic [                 2:0] m_axi_arprot,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,
    input  logic [jv_pkg::AXI_ID_W-1:0] m_axi_rid,
    input  logic [  jv_pkg::AXI_DW-1:0] m_axi_rdata,
    input  logic [                 1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,

    // AXI4-Lite subordinate from the host
    input  logic                         s_axil_awvalid,
    output logic                         s_axil_awready,
    input  logic [  jv_pkg::AXIL_AW-1:0] s_axil_awaddr,
    input  logic [                  2:0] s_axil_awprot,
    input  logic                         s_axil_wvalid,
    output logic                         s_axil_wready,
    input  logic [  jv_pkg::AXIL_DW-1:0] s_axil_wdata,
    input  logic [jv_pkg::AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                         s_axil_bvalid,
    input  logic                         s_axil_bready,
    output logic [                  1:0] s_axil_bresp,
    input  logic                         s_axil_arvalid,
    output logic                         s_axil_arready,
    input  logic [  jv_pkg::AXIL_AW-1:0] s_axil_araddr,
    input  logic [                  2:0] s_axil_arprot,
    output logic                         s_axil_rvalid,
    input  logic                         s_axil_rready,
    output logic [  jv_pkg::AXIL_DW-1:0] s_axil_rdata,
    output logic [                  1:0] s_axil_rresp,

    // Partition controller
           jv_reg_if.manager        part_reg,
           jv_sys_ctrl_if.sys       ctrl,
    input  logic              [1:0] part_irq_i,
    output logic                    irq_o
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  // ==========================================================================
  // Tile DRAM path
  // ==========================================================================
  logic                                     pkt_valid;
  logic                                     pkt_ready;
  pkt_t                                     pkt;
  logic      [N_RD_SLOTS-1:0]               rd_done;
  logic      [N_RD_SLOTS-1:0]               rd_err;
  rsp_info_t [N_RD_SLOTS-1:0]               rd_info;
  logic      [N_RD_SLOTS-1:0][2*BEAT_W-1:0] rd_data;
  logic      [N_RD_SLOTS-1:0]               rd_release;
  logic      [N_WR_SLOTS-1:0]               wr_done;
  logic      [N_WR_SLOTS-1:0]               wr_err;
  rsp_info_t [N_WR_SLOTS-1:0]               wr_info;
  logic      [N_WR_SLOTS-1:0]               wr_release;
  logic                                     ex_done;
  rsp_info_t                                ex_info;
  logic                                     ex_release;

  jv_sys_req_rx u_req_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link       (req_in),
      .pkt_valid_o(pkt_valid),
      .pkt_ready_i(pkt_ready),
      .pkt_o      (pkt)
  );

  jv_sys_dram u_dram (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pkt_valid_i  (pkt_valid),
      .pkt_ready_o  (pkt_ready),
      .pkt_i        (pkt),
      .rd_done_o    (rd_done),
      .rd_err_o     (rd_err),
      .rd_info_o    (rd_info),
      .rd_data_o    (rd_data),
      .rd_release_i (rd_release),
      .wr_done_o    (wr_done),
      .wr_err_o     (wr_err),
      .wr_info_o    (wr_info),
      .wr_release_i (wr_release),
      .ex_done_o    (ex_done),
      .ex_info_o    (ex_info),
      .ex_release_i (ex_release),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  jv_sys_rsp_tx u_rsp_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_done_i   (rd_done),
      .rd_err_i    (rd_err),
      .rd_info_i   (rd_info),
      .rd_data_i   (rd_data),
      .rd_release_o(rd_release),
      .wr_done_i   (wr_done),
      .wr_err_i    (wr_err),
      .wr_info_i   (wr_info),
      .wr_release_o(wr_release),
      .ex_done_i   (ex_done),
      .ex_info_i   (ex_info),
      .ex_release_o(ex_release),
      .link        (rsp_out)
  );

  // ==========================================================================
  // Host registers
  // ==========================================================================
  jv_sys_regs #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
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
      .part_reg      (part_reg),
      .part_irq_i    (part_irq_i),
      .irq_o         (irq_o)
  );

  // ==========================================================================
  // DMA side of the mesh and the controller sideband
  // ==========================================================================
  // The DMA engine is not built. Its request output stays idle and anything
  // arriving on its response input is credited back and dropped.
  logic   [N_VC-1:0] rsp_in_credit_q;
  epoch_t            ack_epoch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_in_credit_q <= '0;
      ack_epoch_q     <= '0;
    end else begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        rsp_in_credit_q[v] <= rsp_in.valid && (rsp_in.vc == VC_W'(v));
      end
      ack_epoch_q <= ctrl.epoch;
    end
  end

  assign rsp_in.credit   = rst_ni ? rsp_in_credit_q : '0;

  assign req_out.valid   = 1'b0;
  assign req_out.vc      = '0;
  assign req_out.head    = 1'b0;
  assign req_out.tail    = 1'b0;
  assign req_out.dst     = '0;
  assign req_out.payload = '0;

  assign ctrl.ack_epoch  = ack_epoch_q;
  assign ctrl.dma_idle   = '1;
  assign ctrl.dma_part   = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{req_out.credit, rsp_in.head, rsp_in.tail, rsp_in.dst,
                           rsp_in.payload, ctrl.part, ctrl.dma_hold};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
