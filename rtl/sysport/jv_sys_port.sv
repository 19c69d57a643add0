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

    // Partition controller and sync unit
           jv_reg_if.manager        part_reg,
           jv_reg_if.manager        mbox_reg,
           jv_sys_ctrl_if.sys       ctrl,
    input  logic              [1:0] part_irq_i,
    input  logic                    mbox_irq_i,
    output logic                    irq_o
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  // ==========================================================================
  // Tile DRAM path
  // ==========================================================================
  logic                                      pkt_valid;
  logic                                      pkt_ready;
  pkt_t                                      pkt;
  logic      [ N_RD_SLOTS-1:0]               rd_done;
  logic      [ N_RD_SLOTS-1:0]               rd_err;
  rsp_info_t [ N_RD_SLOTS-1:0]               rd_info;
  logic      [ N_RD_SLOTS-1:0][2*BEAT_W-1:0] rd_data;
  logic      [ N_RD_SLOTS-1:0]               rd_release;
  logic      [ N_WR_SLOTS-1:0]               wr_done;
  logic      [ N_WR_SLOTS-1:0]               wr_err;
  rsp_info_t [ N_WR_SLOTS-1:0]               wr_info;
  logic      [ N_WR_SLOTS-1:0]               wr_release;
  logic                                      ex_done;
  rsp_info_t                                 ex_info;
  logic                                      ex_release;

  // Order table shared by tile and DMA traffic
  logic      [ N_RD_SLOTS-1:0]               tbl_rd_out;
  logic      [ N_RD_SLOTS-1:0][  LINE_W-1:0] tbl_rd_line;
  logic      [ N_WR_SLOTS-1:0]               tbl_wr_out;
  logic      [ N_WR_SLOTS-1:0][  LINE_W-1:0] tbl_wr_line;
  logic      [OUT_COUNT_W-1:0]               tbl_count;
  logic      [N_DMA_SLOTS-1:0]               dma_rd_claim;
  logic      [N_DMA_SLOTS-1:0]               dma_wr_claim;
  span_t     [N_DMA_SLOTS-1:0]               dma_span;
  logic      [      N_DMA-1:0]               chan_claim;
  logic      [      N_DMA-1:0]               chan_to_dram;
  logic      [      N_DMA-1:0][  LINE_W-1:0] chan_first;
  logic      [      N_DMA-1:0][  LINE_W-1:0] chan_last;
  logic      [OUT_COUNT_W-1:0]               dma_count;
  logic      [OUT_COUNT_W-1:0]               out_count;
  logic                                      tile_issue_ok;
  logic                                      dma_issue_ok;

  // At most 16 transactions outstanding. A cycle can issue one tile request
  // and one DMA read and write, so the DMA keeps three entries spare.
  assign out_count     = tbl_count + dma_count;
  assign tile_issue_ok = (out_count < OUT_COUNT_W'(MAX_OUTSTANDING));
  assign dma_issue_ok  = (out_count <= OUT_COUNT_W'(MAX_OUTSTANDING - 3));

  jv_sys_req_rx u_req_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link       (req_in),
      .pkt_valid_o(pkt_valid),
      .pkt_ready_i(pkt_ready),
      .pkt_o      (pkt)
  );

  // Tile side of the AXI merge
  logic                t_arvalid;
  logic                t_arready;
  logic [AXI_ID_W-1:0] t_arid;
  logic [  AXI_AW-1:0] t_araddr;
  logic [         7:0] t_arlen;
  logic                t_rvalid;
  logic                t_awvalid;
  logic                t_awready;
  logic [AXI_ID_W-1:0] t_awid;
  logic [  AXI_AW-1:0] t_awaddr;
  logic [         7:0] t_awlen;
  logic                t_wvalid;
  logic                t_wready;
  logic [  AXI_DW-1:0] t_wdata;
  logic [AXI_DW/8-1:0] t_wstrb;
  logic                t_wlast;
  logic                t_bvalid;

  jv_sys_dram u_dram (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pkt_valid_i   (pkt_valid),
      .pkt_ready_o   (pkt_ready),
      .pkt_i         (pkt),
      .rd_done_o     (rd_done),
      .rd_err_o      (rd_err),
      .rd_info_o     (rd_info),
      .rd_data_o     (rd_data),
      .rd_release_i  (rd_release),
      .wr_done_o     (wr_done),
      .wr_err_o      (wr_err),
      .wr_info_o     (wr_info),
      .wr_release_i  (wr_release),
      .ex_done_o     (ex_done),
      .ex_info_o     (ex_info),
      .ex_release_i  (ex_release),
      .tbl_rd_out_o  (tbl_rd_out),
      .tbl_rd_line_o (tbl_rd_line),
      .tbl_wr_out_o  (tbl_wr_out),
      .tbl_wr_line_o (tbl_wr_line),
      .tbl_count_o   (tbl_count),
      .dma_rd_claim_i(dma_rd_claim),
      .dma_wr_claim_i(dma_wr_claim),
      .dma_span_i    (dma_span),
      .chan_claim_i  (chan_claim),
      .chan_to_dram_i(chan_to_dram),
      .chan_first_i  (chan_first),
      .chan_last_i   (chan_last),
      .issue_ok_i    (tile_issue_ok),
      .m_axi_awvalid (t_awvalid),
      .m_axi_awready (t_awready),
      .m_axi_awid    (t_awid),
      .m_axi_awaddr  (t_awaddr),
      .m_axi_awlen   (t_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (t_wvalid),
      .m_axi_wready  (t_wready),
      .m_axi_wdata   (t_wdata),
      .m_axi_wstrb   (t_wstrb),
      .m_axi_wlast   (t_wlast),
      .m_axi_bvalid  (t_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (t_arvalid),
      .m_axi_arready (t_arready),
      .m_axi_arid    (t_arid),
      .m_axi_araddr  (t_araddr),
      .m_axi_arlen   (t_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (t_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast)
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
  jv_reg_if dma_reg ();
  logic dma_irq;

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
      .mbox_reg      (mbox_reg),
      .dma_reg       (dma_reg),
      .part_irq_i    (part_irq_i),
      .mbox_irq_i    (mbox_irq_i),
      .dma_irq_i     (dma_irq),
      .irq_o         (irq_o)
  );

  // ==========================================================================
  // DMA engine
  // ==========================================================================
  logic                    step_valid;
  logic                    step_ready;
  dma_step_t               step;
  logic        [N_DMA-1:0] chan_busy;
  logic        [N_DMA-1:0] chan_halt;
  logic        [N_DMA-1:0] chan_run;
  logic                    result_valid;
  dma_result_t             result;
  epoch_t                  ack_epoch_q;

  jv_sys_dma_regs u_dma_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dma_reg        (dma_reg),
      .part_i         (ctrl.part),
      .hold_i         (ctrl.dma_hold),
      .idle_o         (ctrl.dma_idle),
      .part_o         (ctrl.dma_part),
      .step_valid_o   (step_valid),
      .step_ready_i   (step_ready),
      .step_o         (step),
      .chan_busy_i    (chan_busy),
      .halt_i         (chan_halt),
      .run_o          (chan_run),
      .claim_o        (chan_claim),
      .claim_to_dram_o(chan_to_dram),
      .claim_first_o  (chan_first),
      .claim_last_o   (chan_last),
      .result_valid_i (result_valid),
      .result_i       (result),
      .irq_o          (dma_irq)
  );

  // DMA side of the AXI merge
  logic                d_arvalid;
  logic                d_arready;
  logic [AXI_ID_W-1:0] d_arid;
  logic [  AXI_AW-1:0] d_araddr;
  logic [         7:0] d_arlen;
  logic                d_rvalid;
  logic                d_awvalid;
  logic                d_awready;
  logic [AXI_ID_W-1:0] d_awid;
  logic [  AXI_AW-1:0] d_awaddr;
  logic [         7:0] d_awlen;
  logic                d_wvalid;
  logic                d_wready;
  logic [  AXI_DW-1:0] d_wdata;
  logic                d_wlast;
  logic                d_bvalid;

  jv_sys_dma_move u_dma_move (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_valid_i  (step_valid),
      .step_ready_o  (step_ready),
      .step_i        (step),
      .epoch_i       (ctrl.epoch),
      .run_i         (chan_run),
      .chan_busy_o   (chan_busy),
      .halt_o        (chan_halt),
      .result_valid_o(result_valid),
      .result_o      (result),
      .tile_rd_out_i (tbl_rd_out),
      .tile_rd_line_i(tbl_rd_line),
      .tile_wr_out_i (tbl_wr_out),
      .tile_wr_line_i(tbl_wr_line),
      .issue_ok_i    (dma_issue_ok),
      .rd_claim_o    (dma_rd_claim),
      .wr_claim_o    (dma_wr_claim),
      .span_o        (dma_span),
      .out_count_o   (dma_count),
      .req_out       (req_out),
      .rsp_in        (rsp_in),
      .axi_arvalid_o (d_arvalid),
      .axi_arready_i (d_arready),
      .axi_arid_o    (d_arid),
      .axi_araddr_o  (d_araddr),
      .axi_arlen_o   (d_arlen),
      .axi_rvalid_i  (d_rvalid),
      .axi_rid_i     (m_axi_rid),
      .axi_rdata_i   (m_axi_rdata),
      .axi_rresp_i   (m_axi_rresp),
      .axi_rlast_i   (m_axi_rlast),
      .axi_awvalid_o (d_awvalid),
      .axi_awready_i (d_awready),
      .axi_awid_o    (d_awid),
      .axi_awaddr_o  (d_awaddr),
      .axi_awlen_o   (d_awlen),
      .axi_wvalid_o  (d_wvalid),
      .axi_wready_i  (d_wready),
      .axi_wdata_o   (d_wdata),
      .axi_wlast_o   (d_wlast),
      .axi_bvalid_i  (d_bvalid),
      .axi_bid_i     (m_axi_bid),
      .axi_bresp_i   (m_axi_bresp)
  );

  jv_sys_dma_axi u_dma_axi (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .t_arvalid(t_arvalid),
      .t_arready(t_arready),
      .t_arid   (t_arid),
      .t_araddr (t_araddr),
      .t_arlen  (t_arlen),
      .t_rvalid (t_rvalid),
      .t_awvalid(t_awvalid),
      .t_awready(t_awready),
      .t_awid   (t_awid),
      .t_awaddr (t_awaddr),
      .t_awlen  (t_awlen),
      .t_wvalid (t_wvalid),
      .t_wready (t_wready),
      .t_wdata  (t_wdata),
      .t_wstrb  (t_wstrb),
      .t_wlast  (t_wlast),
      .t_bvalid (t_bvalid),
      .d_arvalid(d_arvalid),
      .d_arready(d_arready),
      .d_arid   (d_arid),
      .d_araddr (d_araddr),
      .d_arlen  (d_arlen),
      .d_rvalid (d_rvalid),
      .d_awvalid(d_awvalid),
      .d_awready(d_awready),
      .d_awid   (d_awid),
      .d_awaddr (d_awaddr),
      .d_awlen  (d_awlen),
      .d_wvalid (d_wvalid),
      .d_wready (d_wready),
      .d_wdata  (d_wdata),
      .d_wlast  (d_wlast),
      .d_bvalid (d_bvalid),
      .m_arvalid(m_axi_arvalid),
      .m_arready(m_axi_arready),
      .m_arid   (m_axi_arid),
      .m_araddr (m_axi_araddr),
      .m_arlen  (m_axi_arlen),
      .m_rvalid (m_axi_rvalid),
      .m_rid    (m_axi_rid),
      .m_awvalid(m_axi_awvalid),
      .m_awready(m_axi_awready),
      .m_awid   (m_axi_awid),
      .m_awaddr (m_axi_awaddr),
      .m_awlen  (m_axi_awlen),
      .m_wvalid (m_axi_wvalid),
      .m_wready (m_axi_wready),
      .m_wdata  (m_axi_wdata),
      .m_wstrb  (m_axi_wstrb),
      .m_wlast  (m_axi_wlast),
      .m_bvalid (m_axi_bvalid),
      .m_bid    (m_axi_bid)
  );

  // ==========================================================================
  // Epoch acknowledge
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_epoch_q <= '0;
    end else begin
      ack_epoch_q <= ctrl.epoch;
    end
  end

  assign ctrl.ack_epoch = ack_epoch_q;

endmodule
