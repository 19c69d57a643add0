// ============================================================================
// jv_sys_dram.sv : Tile DRAM requests to AXI4 with order table
// ============================================================================

module jv_sys_dram (
    input logic clk_i,
    input logic rst_ni,

    // Assembled request packets
    input  logic             pkt_valid_i,
    output logic             pkt_ready_o,
    input  jv_sys_pkg::pkt_t pkt_i,

    // Completed transactions towards the response sender
    output logic [jv_sys_pkg::N_RD_SLOTS-1:0] rd_done_o,
    output logic [jv_sys_pkg::N_RD_SLOTS-1:0] rd_err_o,
    output jv_sys_pkg::rsp_info_t [jv_sys_pkg::N_RD_SLOTS-1:0] rd_info_o,
    output logic [jv_sys_pkg::N_RD_SLOTS-1:0][2*jv_sys_pkg::BEAT_W-1:0] rd_data_o,
    input logic [jv_sys_pkg::N_RD_SLOTS-1:0] rd_release_i,
    output logic [jv_sys_pkg::N_WR_SLOTS-1:0] wr_done_o,
    output logic [jv_sys_pkg::N_WR_SLOTS-1:0] wr_err_o,
    output jv_sys_pkg::rsp_info_t [jv_sys_pkg::N_WR_SLOTS-1:0] wr_info_o,
    input logic [jv_sys_pkg::N_WR_SLOTS-1:0] wr_release_i,
    output logic ex_done_o,
    output jv_sys_pkg::rsp_info_t ex_info_o,
    input logic ex_release_i,

    // Order table shared with the DMA slots
    output logic [jv_sys_pkg::N_RD_SLOTS-1:0] tbl_rd_out_o,
    output logic [jv_sys_pkg::N_RD_SLOTS-1:0][jv_sys_pkg::LINE_W-1:0] tbl_rd_line_o,
    output logic [jv_sys_pkg::N_WR_SLOTS-1:0] tbl_wr_out_o,
    output logic [jv_sys_pkg::N_WR_SLOTS-1:0][jv_sys_pkg::LINE_W-1:0] tbl_wr_line_o,
    output logic [jv_sys_pkg::OUT_COUNT_W-1:0] tbl_count_o,
    input logic [jv_sys_pkg::N_DMA_SLOTS-1:0] dma_rd_claim_i,
    input logic [jv_sys_pkg::N_DMA_SLOTS-1:0] dma_wr_claim_i,
    input jv_sys_pkg::span_t [jv_sys_pkg::N_DMA_SLOTS-1:0] dma_span_i,
    input logic [jv_sys_pkg::N_DMA-1:0] chan_claim_i,
    input logic [jv_sys_pkg::N_DMA-1:0] chan_to_dram_i,
    input logic [jv_sys_pkg::N_DMA-1:0][jv_sys_pkg::LINE_W-1:0] chan_first_i,
    input logic [jv_sys_pkg::N_DMA-1:0][jv_sys_pkg::LINE_W-1:0] chan_last_i,
    input logic issue_ok_i,

    // AXI4 manager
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
    input  logic                        m_axi_rlast
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  // ==========================================================================
  // Fixed AXI attributes
  // ==========================================================================
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(DRAM_LOG2_W);
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ==========================================================================
  // Request choice
  // ==========================================================================
  // A waiting request that may leave goes ahead of the receiver. The order
  // checks of the receiver's packet use its own fields, so the choice stays
  // off the lookup path.
  logic      wait_valid;
  pkt_t      wait_pkt;
  logic      wait_line_hit;
  logic      wait_full;
  pkt_t      cand;
  req_head_t in_head;
  line_t     in_line;
  logic      in_read;
  logic      in_write;
  logic      in_must_wait;

  assign cand = wait_valid ? wait_pkt : pkt_i;

  assign in_head = pkt_i.head;
  assign in_line = in_head.addr[AXI_AW-1:WORD_OFS_W];
  assign in_read = (in_head.op == OP_READ) && (in_head.size <= SZ_64);
  assign in_write = (in_head.op == OP_WRITE) && (in_head.size <= SZ_64);

  // ==========================================================================
  // Request decode
  // ==========================================================================
  req_head_t                 head;
  line_t                     line;
  logic                      is_read;
  logic                      is_write;
  logic                      burst;
  logic      [   AXI_AW-1:0] axi_addr;
  rsp_info_t                 info;
  rsp_info_t                 in_info;
  logic      [   BEAT_W-1:0] beat_data[2];
  logic      [BEAT_STRB-1:0] beat_strb[2];

  assign head     = cand.head;
  assign line     = head.addr[AXI_AW-1:WORD_OFS_W];
  assign is_read  = (head.op == OP_READ) && (head.size <= SZ_64);
  assign is_write = (head.op == OP_WRITE) && (head.size <= SZ_64);
  assign burst    = (head.size == SZ_64);
  assign axi_addr = burst ? {line, 6'd0} : {head.addr[AXI_AW-1:5], 5'd0};

  always_comb begin
    info        = '0;
    info.dst    = head.src;
    info.tag    = head.tag;
    info.size   = head.size;
    info.offset = head.addr[WORD_OFS_W-1:0];
  end

  always_comb begin
    in_info        = '0;
    in_info.dst    = in_head.src;
    in_info.tag    = in_head.tag;
    in_info.size   = in_head.size;
    in_info.offset = in_head.addr[WORD_OFS_W-1:0];
  end

  // Data flit k holds bytes 16k to 16k+15 of the 64-byte word. Writes up to
  // 16 bytes carry one flit in the lanes of their 16-byte chunk.
  always_comb begin
    if (head.size > SZ_16) begin
      if (burst || !head.addr[5]) begin
        beat_data[0] = {cand.data[1], cand.data[0]};
        beat_strb[0] = {cand.mask[1], cand.mask[0]};
      end else begin
        beat_data[0] = {cand.data[3], cand.data[2]};
        beat_strb[0] = {cand.mask[3], cand.mask[2]};
      end
    end else if (head.addr[4]) begin
      beat_data[0] = {cand.data[0], 128'd0};
      beat_strb[0] = {cand.mask[0], 16'd0};
    end else begin
      beat_data[0] = {128'd0, cand.data[0]};
      beat_strb[0] = {16'd0, cand.mask[0]};
    end
    beat_data[1] = {cand.data[3], cand.data[2]};
    beat_strb[1] = {cand.mask[3], cand.mask[2]};
  end

  // ==========================================================================
  // Order table and slot state
  // ==========================================================================
  // A slot is busy from issue until its response has left. It is outstanding
  // from issue until RLAST or BRESP, and only outstanding slots order others.
  logic      [N_RD_SLOTS-1:0]               rd_busy_q;
  logic      [N_RD_SLOTS-1:0]               rd_out_q;
  logic      [N_RD_SLOTS-1:0]               rd_err_q;
  logic      [N_RD_SLOTS-1:0]               rd_beat_q;
  line_t                                    rd_line_q    [N_RD_SLOTS];
  rsp_info_t [N_RD_SLOTS-1:0]               rd_info_q;
  logic      [N_RD_SLOTS-1:0][2*BEAT_W-1:0] rd_data_q;
  logic      [N_WR_SLOTS-1:0]               wr_busy_q;
  logic      [N_WR_SLOTS-1:0]               wr_out_q;
  logic      [N_WR_SLOTS-1:0]               wr_err_q;
  line_t                                    wr_line_q    [N_WR_SLOTS];
  rsp_info_t [N_WR_SLOTS-1:0]               wr_info_q;
  logic                                     ex_valid_q;
  rsp_info_t                                ex_info_q;

  slot_t                                    rd_free_slot;
  slot_t                                    wr_free_slot;
  logic                                     rd_any_free;
  logic                                     wr_any_free;
  logic      [N_RD_SLOTS-1:0][  LINE_W-1:0] rd_lines;
  logic      [N_WR_SLOTS-1:0][  LINE_W-1:0] wr_lines;

  always_comb begin
    for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
      rd_lines[i] = rd_line_q[i];
    end
    for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
      wr_lines[i] = wr_line_q[i];
    end
  end

  // Lowest free slot of each kind
  always_comb begin
    rd_free_slot = '0;
    for (int i = N_RD_SLOTS - 1; i >= 0; i--) begin
      if (!rd_busy_q[i]) begin
        rd_free_slot = slot_t'(i);
      end
    end
    wr_free_slot = '0;
    for (int i = N_WR_SLOTS - 1; i >= 0; i--) begin
      if (!wr_busy_q[i]) begin
        wr_free_slot = slot_t'(i);
      end
    end
  end

  assign rd_any_free = !(&rd_busy_q);
  assign wr_any_free = !(&wr_busy_q);

  // Table slots on the receiver's line, and the slots written at issue
  logic                  issue_rd;
  logic                  issue_wr;
  logic [N_RD_SLOTS-1:0] in_rd_same;
  logic [N_WR_SLOTS-1:0] in_wr_same;
  logic [N_RD_SLOTS-1:0] rd_write;
  logic [N_WR_SLOTS-1:0] wr_write;

  always_comb begin
    for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
      in_rd_same[i] = (rd_line_q[i] == in_line);
      rd_write[i]   = issue_rd && (rd_free_slot == slot_t'(i));
    end
    for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
      in_wr_same[i] = (wr_line_q[i] == in_line);
      wr_write[i]   = issue_wr && (wr_free_slot == slot_t'(i));
    end
  end

  // The receiver's request waits for older transactions and DMA claims on
  // its line, and behind any waiting request of its line
  assign in_must_wait = (in_read || in_write) && (wait_line_hit || order_wait_match(
      in_line,
      in_write,
      rd_out_q & in_rd_same,
      wr_out_q & in_wr_same,
      dma_rd_claim_i,
      dma_wr_claim_i,
      dma_span_i,
      chan_claim_i,
      chan_to_dram_i,
      chan_first_i,
      chan_last_i
  ));

  // ==========================================================================
  // Wait buffer
  // ==========================================================================
  logic in_push;

  assign in_push = rst_ni && pkt_valid_i && in_must_wait && !wait_full;

  jv_sys_wait u_wait (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_push_i     (in_push),
      .in_pkt_i      (pkt_i),
      .in_line_i     (in_line),
      .in_write_i    (in_write),
      .in_line_hit_o (wait_line_hit),
      .full_o        (wait_full),
      .leave_valid_o (wait_valid),
      .leave_pkt_o   (wait_pkt),
      .leave_i       (wait_valid && (issue_rd || issue_wr)),
      .tbl_rd_out_i  (rd_out_q),
      .tbl_rd_line_i (rd_lines),
      .tbl_wr_out_i  (wr_out_q),
      .tbl_wr_line_i (wr_lines),
      .tbl_rd_write_i(rd_write),
      .tbl_wr_write_i(wr_write),
      .in_rd_same_i  (in_rd_same),
      .in_wr_same_i  (in_wr_same),
      .dma_rd_claim_i(dma_rd_claim_i),
      .dma_wr_claim_i(dma_wr_claim_i),
      .dma_span_i    (dma_span_i),
      .chan_claim_i  (chan_claim_i),
      .chan_to_dram_i(chan_to_dram_i),
      .chan_first_i  (chan_first_i),
      .chan_last_i   (chan_last_i)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  logic ar_valid_q;
  logic aw_valid_q;
  logic w_valid_q;
  logic w_idx_q;
  logic w_len_q;
  logic ar_space;
  logic aw_space;
  logic w_space;
  logic cand_valid;
  logic issue_ex;

  assign ar_space = !ar_valid_q || m_axi_arready;
  assign aw_space = !aw_valid_q || m_axi_awready;
  assign w_space = !w_valid_q || (m_axi_wready && (w_idx_q == w_len_q));

  // AMO, LR, SC and malformed requests never wait and never use AXI
  assign cand_valid = wait_valid || (pkt_valid_i && !in_must_wait);
  assign issue_rd = rst_ni && cand_valid && is_read && rd_any_free && ar_space && issue_ok_i;
  assign issue_wr   = rst_ni && cand_valid && is_write && wr_any_free && aw_space && w_space
                      && issue_ok_i;
  assign issue_ex = pkt_valid_i && !in_read && !in_write && !ex_valid_q;

  assign pkt_ready_o = rst_ni && (((issue_rd || issue_wr) && !wait_valid) || in_push || issue_ex);

  // ==========================================================================
  // AXI request channels
  // ==========================================================================
  logic [ AXI_ID_W-1:0] ar_id_q;
  logic [   AXI_AW-1:0] ar_addr_q;
  logic                 ar_len_q;
  logic [ AXI_ID_W-1:0] aw_id_q;
  logic [   AXI_AW-1:0] aw_addr_q;
  logic                 aw_len_q;
  logic [   BEAT_W-1:0] w_data_q  [2];
  logic [BEAT_STRB-1:0] w_strb_q  [2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      w_idx_q    <= 1'b0;
      w_len_q    <= 1'b0;
    end else begin
      if (issue_rd) begin
        ar_valid_q <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end

      if (issue_wr) begin
        aw_valid_q <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end

      if (issue_wr) begin
        w_valid_q <= 1'b1;
        w_idx_q   <= 1'b0;
        w_len_q   <= burst;
      end else if (w_valid_q && m_axi_wready) begin
        if (w_idx_q == w_len_q) begin
          w_valid_q <= 1'b0;
        end
        w_idx_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_rd) begin
      ar_id_q   <= AXI_ID_W'(rd_free_slot);
      ar_addr_q <= axi_addr;
      ar_len_q  <= burst;
    end
    if (issue_wr) begin
      aw_id_q     <= AXI_ID_W'(wr_free_slot);
      aw_addr_q   <= axi_addr;
      aw_len_q    <= burst;
      w_data_q[0] <= beat_data[0];
      w_data_q[1] <= beat_data[1];
      w_strb_q[0] <= beat_strb[0];
      w_strb_q[1] <= beat_strb[1];
    end
  end

  assign m_axi_arvalid = rst_ni && ar_valid_q;
  assign m_axi_arid    = ar_id_q;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = {7'd0, ar_len_q};
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;

  assign m_axi_awvalid = rst_ni && aw_valid_q;
  assign m_axi_awid    = aw_id_q;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = {7'd0, aw_len_q};
  assign m_axi_awsize  = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;

  assign m_axi_wvalid = rst_ni && w_valid_q;
  assign m_axi_wdata  = w_data_q[w_idx_q];
  assign m_axi_wstrb  = w_strb_q[w_idx_q];
  assign m_axi_wlast  = (w_idx_q == w_len_q);

  // Every read has its buffer reserved at issue, so R and B are never stalled
  assign m_axi_rready = rst_ni;
  assign m_axi_bready = rst_ni;

  // ==========================================================================
  // Read slots
  // ==========================================================================
  slot_t r_slot;
  logic  r_hit;
  slot_t b_slot;
  logic  b_hit;

  // Beats for an identifier that is not outstanding are dropped
  assign r_slot = m_axi_rid[SLOT_W-1:0];
  assign r_hit = rst_ni && m_axi_rvalid && rd_out_q[r_slot] && (m_axi_rid[AXI_ID_W-1:SLOT_W] == '0);
  assign b_slot = m_axi_bid[SLOT_W-1:0];
  assign b_hit = rst_ni && m_axi_bvalid && wr_out_q[b_slot] && (m_axi_bid[AXI_ID_W-1:SLOT_W] == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      rd_out_q  <= '0;
      rd_err_q  <= '0;
      rd_beat_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
        if (issue_rd && rd_free_slot == slot_t'(i)) begin
          rd_busy_q[i] <= 1'b1;
          rd_out_q[i]  <= 1'b1;
          rd_err_q[i]  <= 1'b0;
          rd_beat_q[i] <= 1'b0;
        end else begin
          if (r_hit && r_slot == slot_t'(i)) begin
            rd_beat_q[i] <= 1'b1;
            if (m_axi_rresp[1]) begin
              rd_err_q[i] <= 1'b1;
            end
            if (m_axi_rlast) begin
              rd_out_q[i] <= 1'b0;
            end
          end
          if (rd_release_i[i]) begin
            rd_busy_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // A single-beat read lands in the half of the 64-byte word it addresses
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
      if (issue_rd && rd_free_slot == slot_t'(i)) begin
        rd_line_q[i] <= line;
        rd_info_q[i] <= info;
      end
      if (r_hit && r_slot == slot_t'(i)) begin
        if (rd_info_q[i].size == SZ_64 ? rd_beat_q[i] : rd_info_q[i].offset[5]) begin
          rd_data_q[i][BEAT_W+:BEAT_W] <= m_axi_rdata;
        end else begin
          rd_data_q[i][0+:BEAT_W] <= m_axi_rdata;
        end
      end
    end
  end

  assign rd_done_o = rd_busy_q & ~rd_out_q;
  assign rd_err_o  = rd_err_q;
  assign rd_info_o = rd_info_q;
  assign rd_data_o = rd_data_q;

  // ==========================================================================
  // Write slots
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_busy_q <= '0;
      wr_out_q  <= '0;
      wr_err_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
        if (issue_wr && wr_free_slot == slot_t'(i)) begin
          wr_busy_q[i] <= 1'b1;
          wr_out_q[i]  <= 1'b1;
          wr_err_q[i]  <= 1'b0;
        end else begin
          if (b_hit && b_slot == slot_t'(i)) begin
            wr_out_q[i] <= 1'b0;
            wr_err_q[i] <= m_axi_bresp[1];
          end
          if (wr_release_i[i]) begin
            wr_busy_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
      if (issue_wr && wr_free_slot == slot_t'(i)) begin
        wr_line_q[i] <= line;
        wr_info_q[i] <= info;
      end
    end
  end

  assign wr_done_o = wr_busy_q & ~wr_out_q;
  assign wr_err_o  = wr_err_q;
  assign wr_info_o = wr_info_q;

  // ==========================================================================
  // Refused operations
  // ==========================================================================
  // AMO, LR, SC and malformed requests to DRAM are answered with an error
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ex_valid_q <= 1'b0;
    end else if (issue_ex) begin
      ex_valid_q <= 1'b1;
    end else if (ex_release_i) begin
      ex_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_ex) begin
      ex_info_q <= in_info;
    end
  end

  assign ex_done_o = ex_valid_q;
  assign ex_info_o = ex_info_q;

  // ==========================================================================
  // Table view
  // ==========================================================================
  always_comb begin
    tbl_count_o = '0;
    for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
      tbl_rd_line_o[i] = rd_line_q[i];
      tbl_count_o      = tbl_count_o + OUT_COUNT_W'(rd_out_q[i]);
    end
    for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
      tbl_wr_line_o[i] = wr_line_q[i];
      tbl_count_o      = tbl_count_o + OUT_COUNT_W'(wr_out_q[i]);
    end
  end

  assign tbl_rd_out_o = rd_out_q;
  assign tbl_wr_out_o = wr_out_q;

  // ==========================================================================
  // Unused fields
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{head.rsvd, head.epoch, head.part, in_head.rsvd, in_head.epoch,
                           in_head.part, m_axi_rresp[0], m_axi_bresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
