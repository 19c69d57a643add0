// ============================================================================
// jv_sys_port_cov.sv : AXI response and register access cover points
// ============================================================================

module jv_sys_port_cov
  import jv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tile requests
    input logic    req_valid,
    input logic    req_head,
    input req_pl_t req_payload,

    // AXI4 manager
    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [AXI_ID_W-1:0] m_axi_awid,
    input logic [  AXI_AW-1:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_arid,
    input logic [  AXI_AW-1:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [         1:0] m_axi_rresp,
    input logic                m_axi_rlast,

    // AXI4-Lite subordinate
    input logic               s_axil_awvalid,
    input logic               s_axil_awready,
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic               s_axil_bvalid,
    input logic               s_axil_bready,
    input logic [        1:0] s_axil_bresp,
    input logic               s_axil_arvalid,
    input logic               s_axil_arready,
    input logic [AXIL_AW-1:0] s_axil_araddr,
    input logic               s_axil_rvalid,
    input logic               s_axil_rready,
    input logic [        1:0] s_axil_rresp
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned WORD_W = AXI_AW - WORD_OFS_W;

  // ==========================================================================
  // AXI responses
  // ==========================================================================
  logic r_take;
  logic b_take;

  assign r_take = m_axi_rvalid && m_axi_rready;
  assign b_take = m_axi_bvalid && m_axi_bready;

  c_axi_read_okay :
  cover property (r_take && m_axi_rresp == AXI_OKAY);
  c_axi_read_slverr :
  cover property (r_take && m_axi_rresp == AXI_SLVERR);
  c_axi_read_decerr :
  cover property (r_take && m_axi_rresp == AXI_DECERR);
  c_axi_write_okay :
  cover property (b_take && m_axi_bresp == AXI_OKAY);
  c_axi_write_slverr :
  cover property (b_take && m_axi_bresp == AXI_SLVERR);
  c_axi_write_decerr :
  cover property (b_take && m_axi_bresp == AXI_DECERR);

  // ==========================================================================
  // Reads behind writes and writes behind reads
  // ==========================================================================
  // A tile request that arrives while an AXI transaction of the other kind
  // to its 64-byte word is open must wait for it (Julier-VPU Interface,
  // section 2.3).
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [WORD_W-1:0]   first;
    logic [WORD_W-1:0]   last;
  } open_t;

  open_t                  writes_q       [$];
  open_t                  reads_q        [$];
  req_head_t              head;
  logic      [WORD_W-1:0] word;
  logic                   read_behind_q;
  logic                   write_behind_q;

  assign head = req_head_t'(req_payload.data);
  assign word = head.addr[AXI_AW-1:WORD_OFS_W];

  function automatic open_t span(logic [AXI_ID_W-1:0] id, logic [AXI_AW-1:0] addr, logic [7:0] len);
    logic [AXI_AW-1:0] end_addr;
    end_addr = addr + ((AXI_AW'(len) + 1) << 5) - 1;
    return '{id: id, first: addr[AXI_AW-1:WORD_OFS_W], last: end_addr[AXI_AW-1:WORD_OFS_W]};
  endfunction

  always @(posedge clk_i) begin
    logic hit;
    if (!rst_ni) begin
      writes_q.delete();
      reads_q.delete();
      read_behind_q  <= 1'b0;
      write_behind_q <= 1'b0;
    end else begin
      read_behind_q  <= 1'b0;
      write_behind_q <= 1'b0;
      if (req_valid && req_head && head.op == OP_READ) begin
        hit = 1'b0;
        foreach (writes_q[i]) begin
          if (word >= writes_q[i].first && word <= writes_q[i].last) hit = 1'b1;
        end
        read_behind_q <= hit;
      end
      if (req_valid && req_head && head.op == OP_WRITE) begin
        hit = 1'b0;
        foreach (reads_q[i]) begin
          if (word >= reads_q[i].first && word <= reads_q[i].last) hit = 1'b1;
        end
        write_behind_q <= hit;
      end

      // Responses of one ID return in issue order
      if (b_take) begin
        foreach (writes_q[i]) begin
          if (writes_q[i].id == m_axi_bid) begin
            writes_q.delete(i);
            break;
          end
        end
      end
      if (r_take && m_axi_rlast) begin
        foreach (reads_q[i]) begin
          if (reads_q[i].id == m_axi_rid) begin
            reads_q.delete(i);
            break;
          end
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        writes_q.push_back(span(m_axi_awid, m_axi_awaddr, m_axi_awlen));
      end
      if (m_axi_arvalid && m_axi_arready) begin
        reads_q.push_back(span(m_axi_arid, m_axi_araddr, m_axi_arlen));
      end
    end
  end

  c_axi_read_behind_write :
  cover property (read_behind_q);
  c_axi_write_behind_read :
  cover property (write_behind_q);

  // ==========================================================================
  // Register accesses
  // ==========================================================================
  // An access counts for its register when it is answered OKAY, so offsets
  // beyond the built tiles, partitions and mailboxes, which answer SLVERR,
  // do not count.
  typedef enum logic [5:0] {
    RC_NONE,
    RC_ID,
    RC_CONFIG,
    RC_IRQ_STATUS,
    RC_IRQ_ENABLE,
    RC_TILE_START_LO,
    RC_TILE_START_HI,
    RC_TILE_CTRL,
    RC_TILE_STATUS,
    RC_PART_CTRL,
    RC_PART_MEMBERS,
    RC_PART_BANKS0,
    RC_PART_BANKS1,
    RC_PART_DRAM_LO,
    RC_PART_DRAM_HI,
    RC_TILE_CFG,
    RC_COMMIT,
    RC_PART_STATUS,
    RC_DRAIN_TIMEOUT,
    RC_PWR_TIMEOUT,
    RC_SHADOW_LOAD,
    RC_ABORT,
    RC_DMA_CONFIG,
    RC_DMA_DRAM_OFS,
    RC_DMA_SHARED_OFS,
    RC_DMA_WORDS,
    RC_DMA_CTRL,
    RC_DMA_STATUS,
    RC_DMA_ERR_ADDR,
    RC_DMA_IRQ,
    RC_MBOX_TX_HI,
    RC_MBOX_RX_HI,
    RC_TILE_DOORBELL,
    RC_HOST_DOORBELL,
    RC_MBOX_DATA,
    RC_MBOX_STATUS
  } reg_class_e;

  function automatic reg_class_e reg_class(logic [AXIL_AW-1:0] addr);
    logic [AXIL_AW-1:0] word_addr;
    word_addr = {addr[AXIL_AW-1:2], 2'b00};
    case (word_addr)
      REG_ID:            return RC_ID;
      REG_CONFIG:        return RC_CONFIG;
      REG_IRQ_STATUS:    return RC_IRQ_STATUS;
      REG_IRQ_ENABLE:    return RC_IRQ_ENABLE;
      REG_COMMIT:        return RC_COMMIT;
      REG_PART_STATUS:   return RC_PART_STATUS;
      REG_DRAIN_TIMEOUT: return RC_DRAIN_TIMEOUT;
      REG_PWR_TIMEOUT:   return RC_PWR_TIMEOUT;
      REG_SHADOW_LOAD:   return RC_SHADOW_LOAD;
      REG_ABORT:         return RC_ABORT;
      16'h3100:          return RC_DMA_IRQ;
      16'h4000:          return RC_MBOX_TX_HI;
      16'h4004:          return RC_MBOX_RX_HI;
      16'h4008:          return RC_TILE_DOORBELL;
      16'h400C:          return RC_HOST_DOORBELL;
      default:           ;
    endcase
    if (word_addr[15:12] == 4'h1) begin
      case (word_addr[4:0])
        TREG_START_LO: return RC_TILE_START_LO;
        TREG_START_HI: return RC_TILE_START_HI;
        TREG_CTRL:     return RC_TILE_CTRL;
        TREG_STATUS:   return RC_TILE_STATUS;
        default:       return RC_NONE;
      endcase
    end
    if (word_addr[15:10] == 6'b0010_00) begin
      case (word_addr[5:0])
        PREG_CTRL:    return RC_PART_CTRL;
        PREG_MEMBERS: return RC_PART_MEMBERS;
        PREG_BANKS0:  return RC_PART_BANKS0;
        PREG_BANKS1:  return RC_PART_BANKS1;
        PREG_DRAM_LO: return RC_PART_DRAM_LO;
        PREG_DRAM_HI: return RC_PART_DRAM_HI;
        default:      return RC_NONE;
      endcase
    end
    if (word_addr[15:10] == 6'b0010_01) begin
      return RC_TILE_CFG;
    end
    if (word_addr[15:8] == 8'h30) begin
      case (word_addr[5:0])
        6'h00:   return RC_DMA_CONFIG;
        6'h04:   return RC_DMA_DRAM_OFS;
        6'h08:   return RC_DMA_SHARED_OFS;
        6'h0C:   return RC_DMA_WORDS;
        6'h10:   return RC_DMA_CTRL;
        6'h14:   return RC_DMA_STATUS;
        6'h18:   return RC_DMA_ERR_ADDR;
        default: return RC_NONE;
      endcase
    end
    if (word_addr[15:8] == 8'h41) begin
      return word_addr[2] ? RC_MBOX_STATUS : RC_MBOX_DATA;
    end
    return RC_NONE;
  endfunction

  logic       [AXIL_AW-1:0] rd_addr_q  [$];
  logic       [AXIL_AW-1:0] wr_addr_q  [$];
  reg_class_e               rd_class_q;
  reg_class_e               wr_class_q;
  logic                     rd_error_q;
  logic                     wr_error_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_addr_q.delete();
      wr_addr_q.delete();
      rd_class_q <= RC_NONE;
      wr_class_q <= RC_NONE;
      rd_error_q <= 1'b0;
      wr_error_q <= 1'b0;
    end else begin
      rd_class_q <= RC_NONE;
      wr_class_q <= RC_NONE;
      rd_error_q <= 1'b0;
      wr_error_q <= 1'b0;
      if (s_axil_rvalid && s_axil_rready && rd_addr_q.size() != 0) begin
        rd_class_q <= (s_axil_rresp == AXI_OKAY) ? reg_class(rd_addr_q[0]) : RC_NONE;
        rd_error_q <= (s_axil_rresp == AXI_SLVERR);
        void'(rd_addr_q.pop_front());
      end
      if (s_axil_bvalid && s_axil_bready && wr_addr_q.size() != 0) begin
        wr_class_q <= (s_axil_bresp == AXI_OKAY) ? reg_class(wr_addr_q[0]) : RC_NONE;
        wr_error_q <= (s_axil_bresp == AXI_SLVERR);
        void'(wr_addr_q.pop_front());
      end
      if (s_axil_arvalid && s_axil_arready) begin
        rd_addr_q.push_back(s_axil_araddr);
      end
      if (s_axil_awvalid && s_axil_awready) begin
        wr_addr_q.push_back(s_axil_awaddr);
      end
    end
  end

  c_reg_read_write_same_cycle :
  cover property (s_axil_arvalid && s_axil_arready && s_axil_awvalid && s_axil_awready);
  c_reg_read_slverr :
  cover property (rd_error_q);
  c_reg_write_slverr :
  cover property (wr_error_q);

  c_reg_read_id :
  cover property (rd_class_q == RC_ID);
  c_reg_read_config :
  cover property (rd_class_q == RC_CONFIG);
  c_reg_read_irq_status :
  cover property (rd_class_q == RC_IRQ_STATUS);
  c_reg_read_irq_enable :
  cover property (rd_class_q == RC_IRQ_ENABLE);
  c_reg_read_tile_start_lo :
  cover property (rd_class_q == RC_TILE_START_LO);
  c_reg_read_tile_start_hi :
  cover property (rd_class_q == RC_TILE_START_HI);
  c_reg_read_tile_ctrl :
  cover property (rd_class_q == RC_TILE_CTRL);
  c_reg_read_tile_status :
  cover property (rd_class_q == RC_TILE_STATUS);
  c_reg_read_part_ctrl :
  cover property (rd_class_q == RC_PART_CTRL);
  c_reg_read_part_members :
  cover property (rd_class_q == RC_PART_MEMBERS);
  c_reg_read_part_banks0 :
  cover property (rd_class_q == RC_PART_BANKS0);
  c_reg_read_part_banks1 :
  cover property (rd_class_q == RC_PART_BANKS1);
  c_reg_read_part_dram_lo :
  cover property (rd_class_q == RC_PART_DRAM_LO);
  c_reg_read_part_dram_hi :
  cover property (rd_class_q == RC_PART_DRAM_HI);
  c_reg_read_tile_cfg :
  cover property (rd_class_q == RC_TILE_CFG);
  c_reg_read_commit :
  cover property (rd_class_q == RC_COMMIT);
  c_reg_read_part_status :
  cover property (rd_class_q == RC_PART_STATUS);
  c_reg_read_drain_timeout :
  cover property (rd_class_q == RC_DRAIN_TIMEOUT);
  c_reg_read_pwr_timeout :
  cover property (rd_class_q == RC_PWR_TIMEOUT);
  c_reg_read_shadow_load :
  cover property (rd_class_q == RC_SHADOW_LOAD);
  c_reg_read_abort :
  cover property (rd_class_q == RC_ABORT);
  c_reg_read_dma_config :
  cover property (rd_class_q == RC_DMA_CONFIG);
  c_reg_read_dma_dram_ofs :
  cover property (rd_class_q == RC_DMA_DRAM_OFS);
  c_reg_read_dma_shared_ofs :
  cover property (rd_class_q == RC_DMA_SHARED_OFS);
  c_reg_read_dma_words :
  cover property (rd_class_q == RC_DMA_WORDS);
  c_reg_read_dma_ctrl :
  cover property (rd_class_q == RC_DMA_CTRL);
  c_reg_read_dma_status :
  cover property (rd_class_q == RC_DMA_STATUS);
  c_reg_read_dma_err_addr :
  cover property (rd_class_q == RC_DMA_ERR_ADDR);
  c_reg_read_dma_irq :
  cover property (rd_class_q == RC_DMA_IRQ);
  c_reg_read_mbox_tx_hi :
  cover property (rd_class_q == RC_MBOX_TX_HI);
  c_reg_read_mbox_rx_hi :
  cover property (rd_class_q == RC_MBOX_RX_HI);
  c_reg_read_tile_doorbell :
  cover property (rd_class_q == RC_TILE_DOORBELL);
  c_reg_read_host_doorbell :
  cover property (rd_class_q == RC_HOST_DOORBELL);
  c_reg_read_mbox_data :
  cover property (rd_class_q == RC_MBOX_DATA);
  c_reg_read_mbox_status :
  cover property (rd_class_q == RC_MBOX_STATUS);

  c_reg_write_id :
  cover property (wr_class_q == RC_ID);
  c_reg_write_config :
  cover property (wr_class_q == RC_CONFIG);
  c_reg_write_irq_status :
  cover property (wr_class_q == RC_IRQ_STATUS);
  c_reg_write_irq_enable :
  cover property (wr_class_q == RC_IRQ_ENABLE);
  c_reg_write_tile_start_lo :
  cover property (wr_class_q == RC_TILE_START_LO);
  c_reg_write_tile_start_hi :
  cover property (wr_class_q == RC_TILE_START_HI);
  c_reg_write_tile_ctrl :
  cover property (wr_class_q == RC_TILE_CTRL);
  c_reg_write_tile_status :
  cover property (wr_class_q == RC_TILE_STATUS);
  c_reg_write_part_ctrl :
  cover property (wr_class_q == RC_PART_CTRL);
  c_reg_write_part_members :
  cover property (wr_class_q == RC_PART_MEMBERS);
  c_reg_write_part_banks0 :
  cover property (wr_class_q == RC_PART_BANKS0);
  c_reg_write_part_banks1 :
  cover property (wr_class_q == RC_PART_BANKS1);
  c_reg_write_part_dram_lo :
  cover property (wr_class_q == RC_PART_DRAM_LO);
  c_reg_write_part_dram_hi :
  cover property (wr_class_q == RC_PART_DRAM_HI);
  c_reg_write_tile_cfg :
  cover property (wr_class_q == RC_TILE_CFG);
  c_reg_write_commit :
  cover property (wr_class_q == RC_COMMIT);
  c_reg_write_part_status :
  cover property (wr_class_q == RC_PART_STATUS);
  c_reg_write_drain_timeout :
  cover property (wr_class_q == RC_DRAIN_TIMEOUT);
  c_reg_write_pwr_timeout :
  cover property (wr_class_q == RC_PWR_TIMEOUT);
  c_reg_write_shadow_load :
  cover property (wr_class_q == RC_SHADOW_LOAD);
  c_reg_write_abort :
  cover property (wr_class_q == RC_ABORT);
  c_reg_write_dma_config :
  cover property (wr_class_q == RC_DMA_CONFIG);
  c_reg_write_dma_dram_ofs :
  cover property (wr_class_q == RC_DMA_DRAM_OFS);
  c_reg_write_dma_shared_ofs :
  cover property (wr_class_q == RC_DMA_SHARED_OFS);
  c_reg_write_dma_words :
  cover property (wr_class_q == RC_DMA_WORDS);
  c_reg_write_dma_ctrl :
  cover property (wr_class_q == RC_DMA_CTRL);
  c_reg_write_dma_status :
  cover property (wr_class_q == RC_DMA_STATUS);
  c_reg_write_dma_err_addr :
  cover property (wr_class_q == RC_DMA_ERR_ADDR);
  c_reg_write_dma_irq :
  cover property (wr_class_q == RC_DMA_IRQ);
  c_reg_write_mbox_tx_hi :
  cover property (wr_class_q == RC_MBOX_TX_HI);
  c_reg_write_mbox_rx_hi :
  cover property (wr_class_q == RC_MBOX_RX_HI);
  c_reg_write_tile_doorbell :
  cover property (wr_class_q == RC_TILE_DOORBELL);
  c_reg_write_host_doorbell :
  cover property (wr_class_q == RC_HOST_DOORBELL);
  c_reg_write_mbox_data :
  cover property (wr_class_q == RC_MBOX_DATA);
  c_reg_write_mbox_status :
  cover property (wr_class_q == RC_MBOX_STATUS);

endmodule

bind jv_sys_port jv_sys_port_cov u_sys_port_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid     (req_in.valid),
    .req_head      (req_in.head),
    .req_payload   (jv_pkg::req_pl_t'(req_in.payload)),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rresp  (s_axil_rresp)
);
