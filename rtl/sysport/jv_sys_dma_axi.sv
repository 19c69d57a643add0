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
  // The sources take turns through a registered turn bit, so the tile ready
  // depends on flip-flops only and the DMA order-table lookup behind
  // d_arvalid never reaches the tile issue stage. A DMA request that was
  // passed over gets the next load, and the tile source loads otherwise.
  logic                ar_valid_q;
  logic [AXI_ID_W-1:0] ar_id_q;
  logic [  AXI_AW-1:0] ar_addr_q;
  logic [         7:0] ar_len_q;
  logic                ar_dma_turn_q;
  logic                ar_load;
  logic                ar_dma;
  logic                ar_tile;

  assign ar_load   = rst_ni && (!ar_valid_q || m_arready);
  assign t_arready = ar_load && !ar_dma_turn_q;
  assign d_arready = ar_load && (ar_dma_turn_q || !t_arvalid);
  assign ar_dma    = d_arvalid && d_arready;
  assign ar_tile   = t_arvalid && t_arready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      ar_dma_turn_q <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= ar_dma || ar_tile;
      end
      ar_dma_turn_q <= d_arvalid && !ar_dma;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_id_q   <= ar_dma ? d_arid : t_arid;
      ar_addr_q <= ar_dma ? d_araddr : t_araddr;
      ar_len_q  <= ar_dma ? d_arlen : t_arlen;
    end
  end

  assign m_arvalid = rst_ni && ar_valid_q;
  assign m_arid    = ar_id_q;
  assign m_araddr  = ar_addr_q;
  assign m_arlen   = ar_len_q;

  // ==========================================================================
  // Write address and data
  // ==========================================================================
  // An AW is taken only while no burst holds the W channel, and its source
  // then holds W until its last beat. The first beat can be taken together
  // with its AW. W beats therefore follow AW order and never reach the port
  // ahead of their own AW.
  logic                wr_lock_q;
  logic                wr_src_q;
  logic                aw_dma_turn_q;
  logic                aw_valid_q;
  logic [AXI_ID_W-1:0] aw_id_q;
  logic [  AXI_AW-1:0] aw_addr_q;
  logic [         7:0] aw_len_q;
  logic                aw_load;
  logic                aw_dma;
  logic                aw_tile;
  logic                w_valid_q;
  logic [  AXI_DW-1:0] w_data_q;
  logic [AXI_DW/8-1:0] w_strb_q;
  logic                w_last_q;
  logic                w_space;
  logic                w_load;
  logic                w_src;
  logic                w_in;
  logic                w_in_last;

  assign aw_load   = rst_ni && !wr_lock_q && (!aw_valid_q || m_awready);
  assign t_awready = aw_load && !aw_dma_turn_q;
  assign d_awready = aw_load && (aw_dma_turn_q || !t_awvalid);
  assign aw_dma    = d_awvalid && d_awready;
  assign aw_tile   = t_awvalid && t_awready;

  // The tile W ready is written without aw_dma, which cannot be set while
  // the tile loads its AW, to keep the DMA lookup off the tile path
  assign w_space   = !w_valid_q || m_wready;
  assign w_src     = wr_lock_q ? wr_src_q : aw_dma;
  assign w_load    = rst_ni && (wr_lock_q || aw_dma || aw_tile) && w_space;
  assign t_wready  = rst_ni && (wr_lock_q ? !wr_src_q : aw_tile) && w_space;
  assign d_wready  = w_load && w_src;
  assign w_in      = w_src ? d_wvalid : t_wvalid;
  assign w_in_last = w_src ? d_wlast : t_wlast;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_valid_q    <= 1'b0;
      aw_dma_turn_q <= 1'b0;
      wr_lock_q     <= 1'b0;
      wr_src_q      <= 1'b0;
      w_valid_q     <= 1'b0;
    end else begin
      aw_dma_turn_q <= d_awvalid && !aw_dma;
      if (aw_load) begin
        aw_valid_q <= aw_dma || aw_tile;
        if (aw_dma || aw_tile) begin
          wr_lock_q <= 1'b1;
          wr_src_q  <= aw_dma;
        end
      end else if (m_awready) begin
        aw_valid_q <= 1'b0;
      end

      if (w_load) begin
        w_valid_q <= w_in;
        if (w_in && w_in_last) begin
          wr_lock_q <= 1'b0;
        end
      end else if (m_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_id_q   <= aw_dma ? d_awid : t_awid;
      aw_addr_q <= aw_dma ? d_awaddr : t_awaddr;
      aw_len_q  <= aw_dma ? d_awlen : t_awlen;
    end
    if (w_load) begin
      w_data_q <= w_src ? d_wdata : t_wdata;
      w_strb_q <= w_src ? '1 : t_wstrb;
      w_last_q <= w_in_last;
    end
  end

  assign m_awvalid = rst_ni && aw_valid_q;
  assign m_awid    = aw_id_q;
  assign m_awaddr  = aw_addr_q;
  assign m_awlen   = aw_len_q;
  assign m_wvalid  = rst_ni && w_valid_q;
  assign m_wdata   = w_data_q;
  assign m_wstrb   = w_strb_q;
  assign m_wlast   = w_last_q;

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
