// ============================================================================
// jv_sys_dma_move.sv : DMA burst slots between AXI and banks
// ============================================================================

module jv_sys_dma_move (
    input logic clk_i,
    input logic rst_ni,

    // Steps from the channel registers
    input  logic                  step_valid_i,
    output logic                  step_ready_o,
    input  jv_sys_pkg::dma_step_t step_i,
    input  jv_pkg::epoch_t        epoch_i,

    input  logic                    [jv_sys_pkg::N_DMA-1:0] run_i,
    output logic                    [jv_sys_pkg::N_DMA-1:0] chan_busy_o,
    output logic                    [jv_sys_pkg::N_DMA-1:0] halt_o,
    output logic                                            result_valid_o,
    output jv_sys_pkg::dma_result_t                         result_o,

    // Order table, tile side and own entries
    input  logic              [ jv_sys_pkg::N_RD_SLOTS-1:0]                         tile_rd_out_i,
    input  logic              [ jv_sys_pkg::N_RD_SLOTS-1:0][jv_sys_pkg::LINE_W-1:0] tile_rd_line_i,
    input  logic              [ jv_sys_pkg::N_WR_SLOTS-1:0]                         tile_wr_out_i,
    input  logic              [ jv_sys_pkg::N_WR_SLOTS-1:0][jv_sys_pkg::LINE_W-1:0] tile_wr_line_i,
    input  logic                                                                    issue_ok_i,
    output logic              [jv_sys_pkg::N_DMA_SLOTS-1:0]                         rd_claim_o,
    output logic              [jv_sys_pkg::N_DMA_SLOTS-1:0]                         wr_claim_o,
    output jv_sys_pkg::span_t [jv_sys_pkg::N_DMA_SLOTS-1:0]                         span_o,
    output logic              [jv_sys_pkg::OUT_COUNT_W-1:0]                         out_count_o,

    // Request network toward the banks
    jv_link_if.tx req_out,
    jv_link_if.rx rsp_in,

    // AXI4 manager, DMA side
    output logic                        axi_arvalid_o,
    input  logic                        axi_arready_i,
    output logic [jv_pkg::AXI_ID_W-1:0] axi_arid_o,
    output logic [  jv_pkg::AXI_AW-1:0] axi_araddr_o,
    output logic [                 7:0] axi_arlen_o,
    input  logic                        axi_rvalid_i,
    input  logic [jv_pkg::AXI_ID_W-1:0] axi_rid_i,
    input  logic [  jv_pkg::AXI_DW-1:0] axi_rdata_i,
    input  logic [                 1:0] axi_rresp_i,
    input  logic                        axi_rlast_i,
    output logic                        axi_awvalid_o,
    input  logic                        axi_awready_i,
    output logic [jv_pkg::AXI_ID_W-1:0] axi_awid_o,
    output logic [  jv_pkg::AXI_AW-1:0] axi_awaddr_o,
    output logic [                 7:0] axi_awlen_o,
    output logic                        axi_wvalid_o,
    input  logic                        axi_wready_i,
    output logic [  jv_pkg::AXI_DW-1:0] axi_wdata_o,
    output logic                        axi_wlast_o,
    input  logic                        axi_bvalid_i,
    input  logic [jv_pkg::AXI_ID_W-1:0] axi_bid_i,
    input  logic [                 1:0] axi_bresp_i
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  localparam int unsigned CRED_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned WORD_W = WORD_BYTES * 8;
  localparam int unsigned N_SLOT = N_DMA_SLOTS;

  typedef enum logic [2:0] {
    S_IDLE,
    S_AR,
    S_R,
    S_SEND,
    S_AW,
    S_W,
    S_B,
    S_DONE
  } slot_state_e;

  typedef logic [DMA_SLOT_W-1:0] slot_t;
  typedef logic [DMA_CHAN_W-1:0] chan_t;

  // ==========================================================================
  // Slot state
  // ==========================================================================
  slot_state_e                                       state_q    [N_SLOT];
  dma_step_t   [         N_SLOT-1:0]                 step_q;
  span_t       [         N_SLOT-1:0]                 span_q;
  logic        [DMA_BURST_WORDS-1:0][    WORD_W-1:0] buf_q      [N_SLOT];
  logic        [         N_SLOT-1:0][           3:0] beat_q;
  logic        [         N_SLOT-1:0][           3:0] sent_q;
  logic        [         N_SLOT-1:0][           3:0] acked_q;
  logic        [         N_SLOT-1:0][DMA_SLOT_W-1:0] rd_order_q;
  logic        [         N_SLOT-1:0][DMA_SLOT_W-1:0] wr_order_q;
  logic        [         N_SLOT-1:0]                 rd_out_q;
  logic        [         N_SLOT-1:0]                 wr_out_q;
  logic        [         N_SLOT-1:0][           2:0] cause_q;
  logic        [         N_SLOT-1:0][          31:0] err_addr_q;
  logic        [          N_DMA-1:0]                 halt_q;
  logic        [         N_SLOT-1:0][    N_SLOT-1:0] before_q;

  logic        [         N_SLOT-1:0]                 halted;
  logic        [         N_SLOT-1:0]                 busy;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      halted[s] = halt_q[step_q[s].chan];
      busy[s]   = (state_q[s] != S_IDLE);
    end
  end

  // ==========================================================================
  // Step intake
  // ==========================================================================
  slot_t free_slot;
  logic  step_take;
  span_t step_span;

  always_comb begin
    free_slot = '0;
    for (int s = N_SLOT - 1; s >= 0; s--) begin
      if (!busy[s]) begin
        free_slot = slot_t'(s);
      end
    end
  end

  assign step_ready_o    = rst_ni && (busy != '1);
  assign step_take       = step_valid_i && step_ready_o;
  assign step_span.page  = step_i.addr[AXI_AW-1:12];
  assign step_span.first = step_i.addr[11:6];
  assign step_span.last  = step_i.addr[11:6] + 6'(step_i.words - 4'd1);

  // ==========================================================================
  // Order table checks
  // ==========================================================================
  // A read waits for older writes on its lines, a write for older reads and
  // writes. Tile entries are older than any DMA burst they overlap, because
  // a DMA claim keeps overlapping tile requests out from the step onward.
  logic  [N_SLOT-1:0] ar_clear;
  logic  [N_SLOT-1:0] aw_clear;
  logic               aw_show;
  slot_t              aw_slot;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      ar_clear[s] = 1'b1;
      aw_clear[s] = 1'b1;
      for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
        if (tile_rd_out_i[i] && span_overlap(span_q[s], line_span(tile_rd_line_i[i]))) begin
          aw_clear[s] = 1'b0;
        end
      end
      for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
        if (tile_wr_out_i[i] && span_overlap(span_q[s], line_span(tile_wr_line_i[i]))) begin
          ar_clear[s] = 1'b0;
          aw_clear[s] = 1'b0;
        end
      end
      for (int unsigned o = 0; o < N_SLOT; o++) begin
        if (o != s && span_overlap(span_q[s], span_q[o])) begin
          if (wr_out_q[o]) begin
            ar_clear[s] = 1'b0;
          end
          if (rd_out_q[o] || wr_out_q[o]) begin
            aw_clear[s] = 1'b0;
          end
        end
      end
      if (aw_show && aw_slot != slot_t'(s) && span_overlap(span_q[s], span_q[aw_slot])) begin
        ar_clear[s] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read address
  // ==========================================================================
  logic  [N_SLOT-1:0] ar_req;
  logic  [N_SLOT-1:0] ar_grant;
  slot_t              ar_slot;
  logic               ar_show;
  logic               ar_take;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      ar_req[s] = (state_q[s] == S_AR) && !halted[s] && ar_clear[s] && issue_ok_i;
    end
  end

  jv_rr_arb #(
      .N(N_SLOT)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .advance_i    (ar_take),
      .grant_o      (ar_grant),
      .grant_idx_o  (ar_slot),
      .grant_valid_o(ar_show)
  );

  assign ar_take       = ar_show && axi_arready_i;
  assign axi_arvalid_o = rst_ni && ar_show;
  assign axi_arid_o    = AXI_ID_W'(DMA_ID_BASE) + AXI_ID_W'(step_q[ar_slot].chan);
  assign axi_araddr_o  = step_q[ar_slot].addr;
  assign axi_arlen_o   = 8'({step_q[ar_slot].words, 1'b0} - 5'd1);

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Beats of one ID return in issue order, so each outstanding read counts
  // the older reads of its channel and takes data once that count is zero.
  chan_t              r_chan;
  logic               r_dma;
  logic  [N_SLOT-1:0] r_hit;
  logic               r_end;

  assign r_chan = chan_t'(axi_rid_i - AXI_ID_W'(DMA_ID_BASE));
  assign r_dma  = rst_ni && axi_rvalid_i && (axi_rid_i >= AXI_ID_W'(DMA_ID_BASE));
  assign r_end  = r_dma && axi_rlast_i;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      r_hit[s] = r_dma && rd_out_q[s] && (step_q[s].chan == r_chan) && (rd_order_q[s] == '0);
    end
  end

  // ==========================================================================
  // Write address and data
  // ==========================================================================
  logic  [N_SLOT-1:0] aw_req;
  logic  [N_SLOT-1:0] aw_grant;
  logic               aw_take;
  logic               w_busy;
  slot_t              w_slot;
  logic  [       3:0] w_beat_q;
  logic               w_last;
  logic               w_take;

  // Writes of one channel reach AW in step order, so an error on B never
  // cancels the write of an older step
  logic  [N_SLOT-1:0] pre_aw;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      pre_aw[s] = step_q[s].to_dram && ((state_q[s] == S_SEND) || (state_q[s] == S_AW));
    end
  end

  always_comb begin
    w_busy = 1'b0;
    w_slot = '0;
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      if (state_q[s] == S_W) begin
        w_busy = 1'b1;
        w_slot = slot_t'(s);
      end
    end
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      aw_req[s] = (state_q[s] == S_AW) && !halted[s] && aw_clear[s] && issue_ok_i && !w_busy
                  && ((before_q[s] & pre_aw) == '0);
    end
  end

  jv_rr_arb #(
      .N(N_SLOT)
  ) u_aw_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (aw_req),
      .advance_i    (aw_take),
      .grant_o      (aw_grant),
      .grant_idx_o  (aw_slot),
      .grant_valid_o(aw_show)
  );

  assign aw_take       = aw_show && axi_awready_i;
  assign axi_awvalid_o = rst_ni && aw_show;
  assign axi_awid_o    = AXI_ID_W'(DMA_ID_BASE) + AXI_ID_W'(step_q[aw_slot].chan);
  assign axi_awaddr_o  = step_q[aw_slot].addr;
  assign axi_awlen_o   = 8'({step_q[aw_slot].words, 1'b0} - 5'd1);

  assign w_last        = (5'(w_beat_q) == {step_q[w_slot].words, 1'b0} - 5'd1);
  assign w_take        = axi_wvalid_o && axi_wready_i;
  assign axi_wvalid_o  = rst_ni && w_busy;
  assign axi_wdata_o   = buf_q[w_slot][w_beat_q[3:1]][w_beat_q[0]*BEAT_W+:BEAT_W];
  assign axi_wlast_o   = w_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 4'd1;
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================
  chan_t              b_chan;
  logic               b_dma;
  logic  [N_SLOT-1:0] b_hit;

  assign b_chan = chan_t'(axi_bid_i - AXI_ID_W'(DMA_ID_BASE));
  assign b_dma  = rst_ni && axi_bvalid_i && (axi_bid_i >= AXI_ID_W'(DMA_ID_BASE));

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      b_hit[s] = b_dma && wr_out_q[s] && (step_q[s].chan == b_chan) && (wr_order_q[s] == '0);
    end
  end

  // ==========================================================================
  // Bank packets
  // ==========================================================================
  // A packet holds the link from head to tail, and slots take turns at
  // packet boundaries. Tag {slot, word} is free again once answered.
  logic  [N_SLOT-1:0] tx_req;
  logic  [N_SLOT-1:0] tx_grant;
  slot_t              tx_pick;
  logic               tx_pick_valid;
  logic               tx_open_q;
  slot_t              tx_slot_q;
  logic  [       2:0] flit_q;
  logic  [CRED_W-1:0] credit_q;
  slot_t              tx_slot;
  logic               send;
  logic               send_head;
  logic               send_tail;
  logic  [       2:0] tx_word;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      tx_req[s] = (state_q[s] == S_SEND) && !halted[s] && (sent_q[s] != step_q[s].words);
    end
  end

  jv_rr_arb #(
      .N(N_SLOT)
  ) u_tx_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (tx_req),
      .advance_i    (send_head),
      .grant_o      (tx_grant),
      .grant_idx_o  (tx_pick),
      .grant_valid_o(tx_pick_valid)
  );

  assign tx_slot   = tx_open_q ? tx_slot_q : tx_pick;
  assign send      = rst_ni && (credit_q != '0) && (tx_open_q || tx_pick_valid);
  assign send_head = send && !tx_open_q;
  assign send_tail = send && (step_q[tx_slot].to_dram || flit_q == 3'(PKT_DATA));
  assign tx_word   = sent_q[tx_slot][2:0];

  logic      [SMEM_WORD_W-1:0] shared_word;
  logic      [ BANK_ROW_W-1:0] bank_row;
  logic      [            3:0] bank_sel;
  dest_t                       bank_dst;
  req_head_t                   head;
  req_pl_t                     flit;
  logic      [            1:0] chunk;

  assign chunk       = 2'(flit_q - 3'd1);
  assign shared_word = step_q[tx_slot].shared_word + SMEM_WORD_W'(tx_word);
  assign bank_sel    = shared_word[3:0] & 4'((5'd1 << step_q[tx_slot].bank_log2) - 5'd1);
  assign bank_row    = BANK_ROW_W'(shared_word >> step_q[tx_slot].bank_log2);
  assign bank_dst    = '{node: step_q[tx_slot].bank_list[bank_sel], ep: EP_BANK};

  always_comb begin
    head       = '0;
    head.epoch = epoch_i;
    head.part  = step_q[tx_slot].part;
    head.tag   = {tx_slot, tx_word};
    head.src   = '{node: '0, ep: EP_SYS};
    head.addr  = NET_ADDR_W'({bank_row, 6'd0});
    head.size  = SZ_64;
    head.op    = step_q[tx_slot].to_dram ? OP_READ : OP_WRITE;
  end

  always_comb begin
    flit = '0;
    if (!tx_open_q) begin
      flit.data = head;
    end else begin
      flit.mask = '1;
      flit.data = buf_q[tx_slot][tx_word][chunk*FLIT_DATA_W+:FLIT_DATA_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_open_q <= 1'b0;
      tx_slot_q <= '0;
      flit_q    <= '0;
      credit_q  <= CRED_W'(VC_DEPTH);
    end else begin
      credit_q <= credit_q + CRED_W'(req_out.credit[0]) - CRED_W'(send);
      if (send) begin
        if (send_tail) begin
          tx_open_q <= 1'b0;
          flit_q    <= '0;
        end else begin
          tx_open_q <= 1'b1;
          tx_slot_q <= tx_slot;
          flit_q    <= flit_q + 3'd1;
        end
      end
    end
  end

  logic                 out_valid_q;
  logic                 out_head_q;
  logic                 out_tail_q;
  dest_t                out_dst_q;
  logic  [REQ_PL_W-1:0] out_payload_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_head_q    <= !tx_open_q;
      out_tail_q    <= send_tail;
      out_dst_q     <= bank_dst;
      out_payload_q <= flit;
    end
  end

  assign req_out.valid   = out_valid_q;
  assign req_out.vc      = 1'b0;
  assign req_out.head    = out_head_q;
  assign req_out.tail    = out_tail_q;
  assign req_out.dst     = out_dst_q;
  assign req_out.payload = out_payload_q;

  // ==========================================================================
  // Bank responses
  // ==========================================================================
  // Every flit has its slot's buffer waiting, so it is taken at once and its
  // credit goes back the next cycle.
  rsp_pl_t            rsp;
  logic               rsp_take;
  logic               rsp_end;
  slot_t              rsp_slot;
  logic    [     2:0] rsp_word;
  logic    [N_VC-1:0] rsp_credit_q;

  assign rsp      = rsp_pl_t'(rsp_in.payload);
  assign rsp_take = rst_ni && rsp_in.valid;
  assign rsp_end  = rsp_take && rsp_in.tail;
  assign rsp_slot = rsp.tag[TAG_W-1:3];
  assign rsp_word = rsp.tag[2:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_credit_q <= '0;
    end else begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        rsp_credit_q[v] <= rsp_in.valid && (rsp_in.vc == VC_W'(v));
      end
    end
  end

  assign rsp_in.credit = rst_ni ? rsp_credit_q : '0;

  // ==========================================================================
  // Slot sequence
  // ==========================================================================
  slot_t              done_slot;
  logic               done_any;
  logic  [N_SLOT-1:0] sent_word;
  logic  [ N_DMA-1:0] fault;

  always_comb begin
    done_slot = '0;
    done_any  = 1'b0;
    for (int s = N_SLOT - 1; s >= 0; s--) begin
      if (state_q[s] == S_DONE) begin
        done_slot = slot_t'(s);
        done_any  = 1'b1;
      end
    end
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      sent_word[s] = send_tail && (tx_slot == slot_t'(s));
    end
  end

  // Older reads and writes of each slot's channel, without the one that
  // finishes in this cycle
  logic [N_SLOT-1:0][DMA_SLOT_W-1:0] rd_older;
  logic [N_SLOT-1:0][DMA_SLOT_W-1:0] wr_older;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      rd_older[s] = '0;
      wr_older[s] = '0;
      for (int unsigned o = 0; o < N_SLOT; o++) begin
        if (rd_out_q[o] && step_q[o].chan == step_q[s].chan && !(r_end && r_hit[o])) begin
          rd_older[s] = rd_older[s] + 1'b1;
        end
        if (wr_out_q[o] && step_q[o].chan == step_q[s].chan && !b_hit[o]) begin
          wr_older[s] = wr_older[s] + 1'b1;
        end
      end
    end
  end

  // Channels with a fault this cycle stop their other slots from the next
  always_comb begin
    fault = '0;
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      if ((r_hit[s] && axi_rresp_i[1]) || (b_hit[s] && axi_bresp_i[1])
          || (rsp_take && rsp_slot == slot_t'(s) && rsp.status != ST_OK)) begin
        fault[step_q[s].chan] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_q <= '0;
    end else begin
      halt_q <= (halt_q & run_i) | fault;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      before_q <= '0;
    end else begin
      for (int unsigned s = 0; s < N_SLOT; s++) begin
        if (step_take && free_slot == slot_t'(s)) begin
          for (int unsigned o = 0; o < N_SLOT; o++) begin
            before_q[s][o] <= pre_aw[o] && (step_q[o].chan == step_i.chan);
          end
        end else begin
          before_q[s] <= before_q[s] & pre_aw;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < N_SLOT; s++) begin
        state_q[s] <= S_IDLE;
      end
      step_q     <= '0;
      span_q     <= '0;
      beat_q     <= '0;
      sent_q     <= '0;
      acked_q    <= '0;
      rd_order_q <= '0;
      wr_order_q <= '0;
      rd_out_q   <= '0;
      wr_out_q   <= '0;
      cause_q    <= '0;
      err_addr_q <= '0;
    end else begin
      for (int unsigned s = 0; s < N_SLOT; s++) begin
        // Same-ID order counts move down as older bursts finish
        if (rd_out_q[s] && r_end && step_q[s].chan == r_chan && rd_order_q[s] != '0) begin
          rd_order_q[s] <= rd_order_q[s] - 1'b1;
        end
        if (wr_out_q[s] && b_dma && step_q[s].chan == b_chan && wr_order_q[s] != '0) begin
          wr_order_q[s] <= wr_order_q[s] - 1'b1;
        end

        // Bank answers
        if (rsp_end && rsp_slot == slot_t'(s)) begin
          acked_q[s] <= acked_q[s] + 4'd1;
        end
        if (rsp_take && rsp_slot == slot_t'(s) && rsp.status != ST_OK
            && cause_q[s] == DMA_CAUSE_NONE) begin
          cause_q[s]    <= DMA_CAUSE_BANK;
          err_addr_q[s] <= 32'({step_q[s].shared_word + SMEM_WORD_W'(rsp_word), 6'd0});
        end
        if (sent_word[s]) begin
          sent_q[s] <= sent_q[s] + 4'd1;
        end

        unique case (state_q[s])
          S_IDLE: begin
            if (step_take && free_slot == slot_t'(s)) begin
              step_q[s]     <= step_i;
              span_q[s]     <= step_span;
              beat_q[s]     <= '0;
              sent_q[s]     <= '0;
              acked_q[s]    <= '0;
              cause_q[s]    <= DMA_CAUSE_NONE;
              err_addr_q[s] <= '0;
              state_q[s]    <= step_i.to_dram ? S_SEND : S_AR;
            end
          end

          // DRAM to banks
          S_AR: begin
            if (halted[s]) begin
              state_q[s] <= S_DONE;
            end else if (ar_take && ar_slot == slot_t'(s)) begin
              rd_out_q[s]   <= 1'b1;
              rd_order_q[s] <= rd_older[s];
              state_q[s]    <= S_R;
            end
          end
          S_R: begin
            if (r_hit[s]) begin
              beat_q[s] <= beat_q[s] + 4'd1;
              if (axi_rresp_i[1] && cause_q[s] == DMA_CAUSE_NONE) begin
                cause_q[s]    <= DMA_CAUSE_AXI;
                err_addr_q[s] <= {step_q[s].dram_word, 6'd0};
              end
              if (axi_rlast_i) begin
                rd_out_q[s] <= 1'b0;
                if (axi_rresp_i[1] || cause_q[s] != DMA_CAUSE_NONE || halted[s]) begin
                  state_q[s] <= S_DONE;
                end else begin
                  state_q[s] <= S_SEND;
                end
              end
            end
          end

          // Packets to the banks until every sent one is answered
          S_SEND: begin
            if ((sent_q[s] == step_q[s].words || halted[s]) && !(tx_open_q && tx_slot_q == slot_t'(s))
                && !sent_word[s] && (acked_q[s] + 4'(rsp_end && rsp_slot == slot_t'(s)) == sent_q[s])) begin
              if (step_q[s].to_dram && !halted[s] && cause_q[s] == DMA_CAUSE_NONE
                  && !(rsp_take && rsp_slot == slot_t'(s) && rsp.status != ST_OK)) begin
                state_q[s] <= S_AW;
              end else begin
                state_q[s] <= S_DONE;
              end
            end
          end

          // Banks to DRAM
          S_AW: begin
            if (halted[s]) begin
              state_q[s] <= S_DONE;
            end else if (aw_take && aw_slot == slot_t'(s)) begin
              wr_out_q[s]   <= 1'b1;
              wr_order_q[s] <= wr_older[s];
              state_q[s]    <= S_W;
            end
          end
          S_W: begin
            if (w_take && w_last) begin
              state_q[s] <= S_B;
            end
          end
          S_B: begin
            if (b_hit[s]) begin
              wr_out_q[s] <= 1'b0;
              if (axi_bresp_i[1] && cause_q[s] == DMA_CAUSE_NONE) begin
                cause_q[s]    <= DMA_CAUSE_AXI;
                err_addr_q[s] <= {step_q[s].dram_word, 6'd0};
              end
              state_q[s] <= S_DONE;
            end
          end

          S_DONE: begin
            if (done_slot == slot_t'(s)) begin
              state_q[s] <= S_IDLE;
            end
          end
          default: state_q[s] <= S_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Data buffers
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      if (r_hit[s]) begin
        buf_q[s][beat_q[s][3:1]][beat_q[s][0]*BEAT_W+:BEAT_W] <= axi_rdata_i;
      end
      if (rsp_take && rsp_slot == slot_t'(s) && step_q[s].to_dram) begin
        buf_q[s][rsp_word][rsp.beat*FLIT_DATA_W+:FLIT_DATA_W] <= rsp.data;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    chan_busy_o = '0;
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      if (busy[s]) begin
        chan_busy_o[step_q[s].chan] = 1'b1;
      end
    end
  end

  // A claim covers a burst from its step to its last R beat or its B
  // response, so tile requests that arrive later stay behind it.
  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      rd_claim_o[s] = (state_q[s] == S_AR) || (state_q[s] == S_R);
      wr_claim_o[s] = step_q[s].to_dram && ((state_q[s] == S_SEND) || (state_q[s] == S_AW)
                                             || (state_q[s] == S_W) || (state_q[s] == S_B));
    end
  end

  assign span_o = span_q;
  assign halt_o = halt_q;

  always_comb begin
    out_count_o = '0;
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      out_count_o = out_count_o + OUT_COUNT_W'(rd_out_q[s]) + OUT_COUNT_W'(wr_out_q[s]);
    end
  end

  assign result_valid_o = done_any;

  always_comb begin
    result_o          = '0;
    result_o.chan     = step_q[done_slot].chan;
    result_o.cause    = cause_q[done_slot];
    result_o.err_addr = err_addr_q[done_slot];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{req_out.credit[1], rsp_in.head, rsp_in.dst, axi_rresp_i[0],
                           axi_bresp_i[0], ar_grant, aw_grant, tx_grant};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
