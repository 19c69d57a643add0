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
  slot_state_e                              state_q    [N_SLOT];
  dma_step_t   [N_SLOT-1:0]                 step_q;
  span_t       [N_SLOT-1:0]                 span_q;
  logic        [N_SLOT-1:0][           3:0] beat_q;
  logic        [N_SLOT-1:0][           3:0] sent_q;
  logic        [N_SLOT-1:0][           3:0] acked_q;
  logic        [N_SLOT-1:0][DMA_SLOT_W-1:0] rd_order_q;
  logic        [N_SLOT-1:0][DMA_SLOT_W-1:0] wr_order_q;
  logic        [N_SLOT-1:0]                 rd_out_q;
  logic        [N_SLOT-1:0]                 wr_out_q;
  logic        [N_SLOT-1:0][           2:0] cause_q;
  logic        [N_SLOT-1:0][          31:0] err_addr_q;
  logic        [ N_DMA-1:0]                 halt_q;
  logic        [N_SLOT-1:0][    N_SLOT-1:0] before_q;

  logic        [N_SLOT-1:0]                 halted;
  logic        [N_SLOT-1:0]                 busy;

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
  logic  [N_SLOT-1:0] ar_table_clear;
  logic  [N_SLOT-1:0] aw_clear;
  logic               aw_show;
  slot_t              aw_slot;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      ar_table_clear[s] = 1'b1;
      aw_clear[s]       = 1'b1;
      for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
        if (tile_rd_out_i[i] && span_overlap(span_q[s], line_span(tile_rd_line_i[i]))) begin
          aw_clear[s] = 1'b0;
        end
      end
      for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
        if (tile_wr_out_i[i] && span_overlap(span_q[s], line_span(tile_wr_line_i[i]))) begin
          ar_table_clear[s] = 1'b0;
          aw_clear[s]       = 1'b0;
        end
      end
      for (int unsigned o = 0; o < N_SLOT; o++) begin
        if (o != s && span_overlap(span_q[s], span_q[o])) begin
          if (wr_out_q[o]) begin
            ar_table_clear[s] = 1'b0;
          end
          if (rd_out_q[o] || wr_out_q[o]) begin
            aw_clear[s] = 1'b0;
          end
        end
      end
    end
  end

  // A block of its own, because the AW request reads aw_clear and a shared
  // block would form a false loop in simulation
  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      ar_clear[s] = ar_table_clear[s] &&
          !(aw_show && aw_slot != slot_t'(s) && span_overlap(span_q[s], span_q[aw_slot]));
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
  logic               w_done;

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
  // Buffer and bank side
  // ==========================================================================
  logic  [N_SLOT-1:0] tx_req;
  logic  [N_SLOT-1:0] sent_word;
  logic  [N_SLOT-1:0] tx_open;
  logic               rsp_take;
  logic               rsp_end;
  logic               rsp_ok;
  slot_t              rsp_slot;
  logic  [       2:0] rsp_word;

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      tx_req[s] = (state_q[s] == S_SEND) && !halted[s] && (sent_q[s] != step_q[s].words);
    end
  end

  jv_sys_dma_bank u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .epoch_i     (epoch_i),
      .step_i      (step_q),
      .tx_req_i    (tx_req),
      .sent_i      (sent_q),
      .sent_word_o (sent_word),
      .tx_open_o   (tx_open),
      .rsp_take_o  (rsp_take),
      .rsp_end_o   (rsp_end),
      .rsp_ok_o    (rsp_ok),
      .rsp_slot_o  (rsp_slot),
      .rsp_word_o  (rsp_word),
      .r_hit_i     (r_hit),
      .r_beat_i    (beat_q),
      .r_data_i    (axi_rdata_i),
      .w_busy_i    (w_busy),
      .w_slot_i    (w_slot),
      .axi_wvalid_o(axi_wvalid_o),
      .axi_wready_i(axi_wready_i),
      .axi_wdata_o (axi_wdata_o),
      .axi_wlast_o (axi_wlast_o),
      .w_done_o    (w_done),
      .req_out     (req_out),
      .rsp_in      (rsp_in)
  );

  // ==========================================================================
  // Slot sequence
  // ==========================================================================
  slot_t             done_slot;
  logic              done_any;
  logic  [N_DMA-1:0] fault;

  always_comb begin
    done_slot = '0;
    done_any  = 1'b0;
    for (int s = N_SLOT - 1; s >= 0; s--) begin
      if (state_q[s] == S_DONE) begin
        done_slot = slot_t'(s);
        done_any  = 1'b1;
      end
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
          || (rsp_take && rsp_slot == slot_t'(s) && !rsp_ok)) begin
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
        if (rsp_take && rsp_slot == slot_t'(s) && !rsp_ok && cause_q[s] == DMA_CAUSE_NONE) begin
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
            if ((sent_q[s] == step_q[s].words || halted[s]) && !tx_open[s]
                && !sent_word[s] && (acked_q[s] + 4'(rsp_end && rsp_slot == slot_t'(s)) == sent_q[s])) begin
              if (step_q[s].to_dram && !halted[s] && cause_q[s] == DMA_CAUSE_NONE
                  && !(rsp_take && rsp_slot == slot_t'(s) && !rsp_ok)) begin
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
            if (w_done) begin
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
  assign unused_inputs = ^{axi_rresp_i[0], axi_bresp_i[0], ar_grant, aw_grant};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
