// ============================================================================
// jv_sys_dma_axi.sv : AXI4 merge of tile and DMA traffic
// ============================================================================

module jv_sys_dma_axi (
    input logic clk_i,
    input logic rst_ni,

    // Tile side
    input  logic                        t_arvalid,
    output logic                        t_arready,
    input  logic [jv_pkg::AXI_ID_W-1:0] t_arid,
    input  logic [  jv_pkg::AXI_AW-1:0] t_araddr,
    input  logic [                 7:0] t_arlen,
    output logic                        t_rvalid,
    input  logic                        t_awvalid,
    output logic                        t_awready,
    input  logic [jv_pkg::AXI_ID_W-1:0] t_awid,
    input  logic [  jv_pkg::AXI_AW-1:0] t_awaddr,
    input  logic [                 7:0] t_awlen,
    input  logic                        t_wvalid,
    output logic                        t_wready,
    input  logic [  jv_pkg::AXI_DW-1:0] t_wdata,
    input  logic [jv_pkg::AXI_DW/8-1:0] t_wstrb,
    input  logic                        t_wlast,
    output logic                        t_bvalid,

    // DMA side
    input  logic                        d_arvalid,
    output logic                        d_arready,
    input  logic [jv_pkg::AXI_ID_W-1:0] d_arid,
    input  logic [  jv_pkg::AXI_AW-1:0] d_araddr,
    input  logic [                 7:0] d_arlen,
    output logic                        d_rvalid,
    input  logic                        d_awvalid,
    output logic                        d_awready,
    input  logic [jv_pkg::AXI_ID_W-1:0] d_awid,
    input  logic [  jv_pkg::AXI_AW-1:0] d_awaddr,
    input  logic [                 7:0] d_awlen,
    input  logic                        d_wvalid,
    output logic                        d_wready,
    input  logic [  jv_pkg::AXI_DW-1:0] d_wdata,
    input  logic                        d_wlast,
    output logic                        d_bvalid,

    // Port
    output logic                        m_arvalid,
    input  logic                        m_arready,
    output logic [jv_pkg::AXI_ID_W-1:0] m_arid,
    output logic [  jv_pkg::AXI_AW-1:0] m_araddr,
    output logic [                 7:0] m_arlen,
    input  logic                        m_rvalid,
    input  logic [jv_pkg::AXI_ID_W-1:0] m_rid,
    output logic                        m_awvalid,
    input  logic                        m_awready,
    output logic [jv_pkg::AXI_ID_W-1:0] m_awid,
    output logic [  jv_pkg::AXI_AW-1:0] m_awaddr,
    output logic [                 7:0] m_awlen,
    output logic                        m_wvalid,
    input  logic                        m_wready,
    output logic [  jv_pkg::AXI_DW-1:0] m_wdata,
    output logic [jv_pkg::AXI_DW/8-1:0] m_wstrb,
    output logic                        m_wlast,
    input  logic                        m_bvalid,
    input  logic [jv_pkg::AXI_ID_W-1:0] m_bid
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  // ==========================================================================
  // Read address
  // ==========================================================================
  // A presented AR keeps its source until it is taken, because AXI does not
  // allow the payload of a valid transfer to change.
  logic ar_lock_q;
  logic ar_src_q;
  logic ar_last_q;
  logic ar_src;

  always_comb begin
    if (ar_lock_q) begin
      ar_src = ar_src_q;
    end else if (t_arvalid && d_arvalid) begin
      ar_src = !ar_last_q;
    end else begin
      ar_src = d_arvalid;
    end
  end

  assign m_arvalid = rst_ni && (ar_src ? d_arvalid : t_arvalid);
  assign m_arid    = ar_src ? d_arid : t_arid;
  assign m_araddr  = ar_src ? d_araddr : t_araddr;
  assign m_arlen   = ar_src ? d_arlen : t_arlen;
  assign t_arready = rst_ni && !ar_src && m_arready;
  assign d_arready = rst_ni && ar_src && m_arready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_lock_q <= 1'b0;
      ar_src_q  <= 1'b0;
      ar_last_q <= 1'b0;
    end else begin
      ar_lock_q <= m_arvalid && !m_arready;
      ar_src_q  <= ar_src;
      if (m_arvalid && m_arready) begin
        ar_last_q <= ar_src;
      end
    end
  end

  // ==========================================================================
  // Write address and data
  // ==========================================================================
  // A write burst owns both channels from its AW until its last W beat, so W
  // beats always follow AW order and bursts never interleave.
  logic wr_lock_q;
  logic wr_src_q;
  logic wr_last_q;
  logic aw_sent_q;
  logic w_sent_q;
  logic wr_src;
  logic aw_open;
  logic w_open;
  logic aw_take;
  logic w_end;

  always_comb begin
    if (wr_lock_q) begin
      wr_src = wr_src_q;
    end else if (t_awvalid && d_awvalid) begin
      wr_src = !wr_last_q;
    end else begin
      wr_src = d_awvalid;
    end
  end

  assign aw_open   = !wr_lock_q || !aw_sent_q;
  assign w_open    = !wr_lock_q || !w_sent_q;

  assign m_awvalid = rst_ni && aw_open && (wr_src ? d_awvalid : t_awvalid);
  assign m_awid    = wr_src ? d_awid : t_awid;
  assign m_awaddr  = wr_src ? d_awaddr : t_awaddr;
  assign m_awlen   = wr_src ? d_awlen : t_awlen;
  assign t_awready = rst_ni && aw_open && !wr_src && m_awready;
  assign d_awready = rst_ni && aw_open && wr_src && m_awready;

  assign m_wvalid  = rst_ni && w_open && (wr_src ? d_wvalid : t_wvalid);
  assign m_wdata   = wr_src ? d_wdata : t_wdata;
  assign m_wstrb   = wr_src ? '1 : t_wstrb;
  assign m_wlast   = wr_src ? d_wlast : t_wlast;
  assign t_wready  = rst_ni && w_open && !wr_src && m_wready;
  assign d_wready  = rst_ni && w_open && wr_src && m_wready;

  assign aw_take   = m_awvalid && m_awready;
  assign w_end     = m_wvalid && m_wready && m_wlast;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_lock_q <= 1'b0;
      wr_src_q  <= 1'b0;
      wr_last_q <= 1'b0;
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      if (!wr_lock_q) begin
        if (m_awvalid || m_wvalid) begin
          wr_src_q  <= wr_src;
          wr_last_q <= wr_src;
          aw_sent_q <= aw_take;
          w_sent_q  <= w_end;
          wr_lock_q <= !(aw_take && w_end);
        end
      end else begin
        if (aw_take) begin
          aw_sent_q <= 1'b1;
        end
        if (w_end) begin
          w_sent_q <= 1'b1;
        end
        if ((aw_sent_q || aw_take) && (w_sent_q || w_end)) begin
          wr_lock_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  logic r_dma;
  logic b_dma;

  assign r_dma    = (m_rid >= AXI_ID_W'(DMA_ID_BASE));
  assign b_dma    = (m_bid >= AXI_ID_W'(DMA_ID_BASE));
  assign t_rvalid = m_rvalid && !r_dma;
  assign d_rvalid = m_rvalid && r_dma;
  assign t_bvalid = m_bvalid && !b_dma;
  assign d_bvalid = m_bvalid && b_dma;

endmodule
