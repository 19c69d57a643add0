// ============================================================================
// jv_sys_dma_move.sv : DMA burst mover between AXI and banks
// ============================================================================

module jv_sys_dma_move (
    input logic clk_i,
    input logic rst_ni,

    // Steps from the channel registers
    input  logic                  step_valid_i,
    output logic                  step_ready_o,
    input  jv_sys_pkg::dma_step_t step_i,
    input  jv_pkg::epoch_t        epoch_i,

    output logic                                                 busy_o,
    output logic                    [jv_sys_pkg::DMA_CHAN_W-1:0] chan_o,
    output logic                                                 result_valid_o,
    output jv_sys_pkg::dma_result_t                              result_o,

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
    input  logic [                 1:0] axi_bresp_i
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  localparam int unsigned CRED_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned WORD_W = WORD_BYTES * 8;

  typedef enum logic [2:0] {
    MV_IDLE,
    MV_AR,
    MV_R,
    MV_SEND,
    MV_WAIT,
    MV_AW,
    MV_B,
    MV_DONE
  } mv_state_e;

  // ==========================================================================
  // Step state
  // ==========================================================================
  mv_state_e                                   state_q;
  dma_step_t                                   step_q;
  logic      [DMA_BURST_WORDS-1:0][WORD_W-1:0] buf_q;
  logic      [                3:0]             beat_q;
  logic      [                2:0]             word_q;
  logic      [                2:0]             flit_q;
  logic      [                3:0]             rsp_count_q;
  logic                                        aw_done_q;
  logic                                        w_done_q;
  logic      [                2:0]             cause_q;
  logic      [               31:0]             err_addr_q;
  logic      [         CRED_W-1:0]             credit_q;

  logic      [                4:0]             last_beat;
  logic      [                2:0]             last_flit;

  assign last_beat = {step_q.words, 1'b0} - 5'd1;
  assign last_flit = step_q.to_dram ? 3'd0 : 3'(PKT_DATA);

  // ==========================================================================
  // Bank packets
  // ==========================================================================
  logic      [SMEM_WORD_W-1:0] shared_word;
  logic      [ BANK_ROW_W-1:0] bank_row;
  logic      [            3:0] bank_sel;
  dest_t                       bank_dst;
  req_head_t                   head;
  req_pl_t                     flit;
  logic                        send;
  logic      [            1:0] chunk;

  assign chunk = 2'(flit_q - 3'd1);

  assign shared_word = step_q.shared_word + SMEM_WORD_W'(word_q);
  assign bank_sel    = shared_word[3:0] & 4'((5'd1 << step_q.bank_log2) - 5'd1);
  assign bank_row    = BANK_ROW_W'(shared_word >> step_q.bank_log2);
  assign bank_dst    = '{node: step_q.bank_list[bank_sel], ep: EP_BANK};

  always_comb begin
    head       = '0;
    head.epoch = epoch_i;
    head.part  = step_q.part;
    head.tag   = TAG_W'(word_q);
    head.src   = '{node: '0, ep: EP_SYS};
    head.addr  = NET_ADDR_W'({bank_row, 6'd0});
    head.size  = SZ_64;
    head.op    = step_q.to_dram ? OP_READ : OP_WRITE;
  end

  always_comb begin
    flit = '0;
    if (flit_q == '0) begin
      flit.data = head;
    end else begin
      flit.mask = '1;
      flit.data = buf_q[word_q][chunk*FLIT_DATA_W+:FLIT_DATA_W];
    end
  end

  assign send = rst_ni && (state_q == MV_SEND) && (credit_q != '0);

  logic                 out_valid_q;
  logic                 out_head_q;
  logic                 out_tail_q;
  dest_t                out_dst_q;
  logic  [REQ_PL_W-1:0] out_payload_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      credit_q    <= CRED_W'(VC_DEPTH);
    end else begin
      out_valid_q <= send;
      credit_q    <= credit_q + CRED_W'(req_out.credit[0]) - CRED_W'(send);
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_head_q    <= (flit_q == '0);
      out_tail_q    <= (flit_q == last_flit);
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
  // Every flit is taken at once, so its credit goes back the next cycle.
  // Answers to the first words can arrive while later words are still sent.
  rsp_pl_t            rsp;
  logic               rsp_open;
  logic               rsp_take;
  logic               rsp_last;
  logic    [N_VC-1:0] rsp_credit_q;
  logic    [     2:0] rsp_word;

  assign rsp = rsp_pl_t'(rsp_in.payload);
  assign rsp_open = (state_q == MV_SEND) || (state_q == MV_WAIT);
  assign rsp_take = rst_ni && rsp_in.valid && rsp_open;
  assign rsp_word = rsp.tag[2:0];
  assign rsp_last = rsp_take && rsp_in.tail && (state_q == MV_WAIT)
                  && (rsp_count_q == step_q.words - 4'd1);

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
  // Sequence
  // ==========================================================================
  logic step_take;
  logic r_take;
  logic aw_take;
  logic w_take;

  assign step_ready_o = rst_ni && (state_q == MV_IDLE);
  assign step_take    = step_valid_i && step_ready_o;
  assign r_take       = rst_ni && axi_rvalid_i && (state_q == MV_R);
  assign aw_take      = axi_awvalid_o && axi_awready_i;
  assign w_take       = axi_wvalid_o && axi_wready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= MV_IDLE;
      beat_q      <= '0;
      word_q      <= '0;
      flit_q      <= '0;
      rsp_count_q <= '0;
      aw_done_q   <= 1'b0;
      w_done_q    <= 1'b0;
      cause_q     <= DMA_CAUSE_NONE;
      err_addr_q  <= '0;
      step_q      <= '0;
    end else begin
      unique case (state_q)
        MV_IDLE: begin
          if (step_take) begin
            step_q      <= step_i;
            beat_q      <= '0;
            word_q      <= '0;
            flit_q      <= '0;
            rsp_count_q <= '0;
            aw_done_q   <= 1'b0;
            w_done_q    <= 1'b0;
            cause_q     <= DMA_CAUSE_NONE;
            err_addr_q  <= '0;
            state_q     <= step_i.to_dram ? MV_SEND : MV_AR;
          end
        end

        // DRAM to banks
        MV_AR: begin
          if (axi_arready_i) begin
            state_q <= MV_R;
          end
        end
        MV_R: begin
          if (r_take) begin
            beat_q <= beat_q + 4'd1;
            if (axi_rresp_i[1] && cause_q == DMA_CAUSE_NONE) begin
              cause_q    <= DMA_CAUSE_AXI;
              err_addr_q <= {step_q.dram_word, 6'd0};
            end
            if (axi_rlast_i) begin
              state_q <= (axi_rresp_i[1] || cause_q != DMA_CAUSE_NONE) ? MV_DONE : MV_SEND;
            end
          end
        end

        // Packets to the banks, then their answers
        MV_SEND: begin
          if (rsp_take && rsp_in.tail) begin
            rsp_count_q <= rsp_count_q + 4'd1;
          end
          if (rsp_take && rsp.status != ST_OK && cause_q == DMA_CAUSE_NONE) begin
            cause_q    <= DMA_CAUSE_BANK;
            err_addr_q <= 32'({step_q.shared_word + SMEM_WORD_W'(rsp_word), 6'd0});
          end
          if (send) begin
            if (flit_q == last_flit) begin
              flit_q <= '0;
              word_q <= word_q + 3'd1;
              if (word_q == 3'(step_q.words - 4'd1)) begin
                state_q <= MV_WAIT;
              end
            end else begin
              flit_q <= flit_q + 3'd1;
            end
          end
        end
        MV_WAIT: begin
          if (rsp_take && rsp_in.tail) begin
            rsp_count_q <= rsp_count_q + 4'd1;
          end
          if (rsp_take && rsp.status != ST_OK && cause_q == DMA_CAUSE_NONE) begin
            cause_q    <= DMA_CAUSE_BANK;
            err_addr_q <= 32'({step_q.shared_word + SMEM_WORD_W'(rsp_word), 6'd0});
          end
          if (rsp_last) begin
            if (!step_q.to_dram || cause_q != DMA_CAUSE_NONE || rsp.status != ST_OK) begin
              state_q <= MV_DONE;
            end else begin
              state_q <= MV_AW;
            end
          end
        end

        // Banks to DRAM
        MV_AW: begin
          if (aw_take) begin
            aw_done_q <= 1'b1;
          end
          if (w_take) begin
            beat_q <= beat_q + 4'd1;
            if (5'(beat_q) == last_beat) begin
              w_done_q <= 1'b1;
            end
          end
          if ((aw_done_q || aw_take) && (w_done_q || (w_take && 5'(beat_q) == last_beat))) begin
            state_q <= MV_B;
          end
        end
        MV_B: begin
          if (axi_bvalid_i) begin
            if (axi_bresp_i[1]) begin
              cause_q    <= DMA_CAUSE_AXI;
              err_addr_q <= {step_q.dram_word, 6'd0};
            end
            state_q <= MV_DONE;
          end
        end

        MV_DONE: state_q <= MV_IDLE;
        default: state_q <= MV_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Data buffer
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (r_take) begin
      buf_q[beat_q[3:1]][beat_q[0]*BEAT_W+:BEAT_W] <= axi_rdata_i;
    end
    if (rsp_take && step_q.to_dram && rsp.status == ST_OK) begin
      buf_q[rsp_word][rsp.beat*FLIT_DATA_W+:FLIT_DATA_W] <= rsp.data;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  logic [AXI_ID_W-1:0] dma_id;

  assign dma_id         = AXI_ID_W'(DMA_ID_BASE) + AXI_ID_W'(step_q.chan);

  assign axi_arvalid_o  = rst_ni && (state_q == MV_AR);
  assign axi_arid_o     = dma_id;
  assign axi_araddr_o   = step_q.addr;
  assign axi_arlen_o    = 8'(last_beat);

  assign axi_awvalid_o  = rst_ni && (state_q == MV_AW) && !aw_done_q;
  assign axi_awid_o     = dma_id;
  assign axi_awaddr_o   = step_q.addr;
  assign axi_awlen_o    = 8'(last_beat);
  assign axi_wvalid_o   = rst_ni && (state_q == MV_AW) && !w_done_q;
  assign axi_wdata_o    = buf_q[beat_q[3:1]][beat_q[0]*BEAT_W+:BEAT_W];
  assign axi_wlast_o    = (5'(beat_q) == last_beat);

  assign busy_o         = (state_q != MV_IDLE);
  assign chan_o         = step_q.chan;
  assign result_valid_o = (state_q == MV_DONE);

  always_comb begin
    result_o          = '0;
    result_o.chan     = step_q.chan;
    result_o.cause    = cause_q;
    result_o.err_addr = err_addr_q;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{req_out.credit[1], rsp_in.head, rsp_in.dst, axi_rresp_i[0],
                           axi_bresp_i[0], rsp.tag[TAG_W-1:3]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
