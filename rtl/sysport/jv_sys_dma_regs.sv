// ============================================================================
// jv_sys_dma_regs.sv : DMA channel registers and step scheduling
// ============================================================================

module jv_sys_dma_regs (
    input logic clk_i,
    input logic rst_ni,

    // Host access to the DMA range
    jv_reg_if.sub dma_reg,

    // Partition entries and commit sideband
    input  jv_pkg::part_cfg_t [jv_pkg::MAX_PARTITIONS-1:0]                     part_i,
    input  logic              [     jv_sys_pkg::N_DMA-1:0]                     hold_i,
    output logic              [     jv_sys_pkg::N_DMA-1:0]                     idle_o,
    output logic              [     jv_sys_pkg::N_DMA-1:0][jv_pkg::PART_W-1:0] part_o,

    // Steps to the mover
    output logic                  step_valid_o,
    input  logic                  step_ready_i,
    output jv_sys_pkg::dma_step_t step_o,

    // Step results from the mover
    input  logic                    [jv_sys_pkg::N_DMA-1:0]                         chan_busy_i,
    input  logic                    [jv_sys_pkg::N_DMA-1:0]                         halt_i,
    output logic                    [jv_sys_pkg::N_DMA-1:0]                         run_o,
    output logic                    [jv_sys_pkg::N_DMA-1:0]                         claim_o,
    output logic                    [jv_sys_pkg::N_DMA-1:0]                         claim_to_dram_o,
    output logic                    [jv_sys_pkg::N_DMA-1:0][jv_sys_pkg::LINE_W-1:0] claim_first_o,
    output logic                    [jv_sys_pkg::N_DMA-1:0][jv_sys_pkg::LINE_W-1:0] claim_last_o,
    input  logic                                                                    result_valid_i,
    input  jv_sys_pkg::dma_result_t                                                 result_i,

    output logic irq_o
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  // ==========================================================================
  // Register layout
  // ==========================================================================
  localparam logic [3:0] R_CONFIG = 4'd0;
  localparam logic [3:0] R_DRAM_OFS = 4'd1;
  localparam logic [3:0] R_SHARED_OFS = 4'd2;
  localparam logic [3:0] R_WORDS = 4'd3;
  localparam logic [3:0] R_CTRL = 4'd4;
  localparam logic [3:0] R_STATUS = 4'd5;
  localparam logic [3:0] R_ERR_ADDR = 4'd6;

  localparam logic [11:0] DMA_IRQ_OFS = 12'h100;
  localparam int unsigned DIR_BIT = 8;

  typedef enum logic [1:0] {
    CH_IDLE,
    CH_WAIT,
    CH_RUN
  } chan_state_e;

  typedef logic [DMA_CHAN_W-1:0] chan_t;

  // ==========================================================================
  // Channel state
  // ==========================================================================
  chan_state_e                               state_q       [N_DMA];
  logic        [ N_DMA-1:0][     PART_W-1:0] cfg_part_q;
  logic        [ N_DMA-1:0]                  cfg_dir_q;
  logic        [ N_DMA-1:0][DRAM_WORD_W-1:0] dram_word_q;
  logic        [ N_DMA-1:0][SMEM_WORD_W-1:0] shared_word_q;
  logic        [ N_DMA-1:0][DMA_WORDS_W-1:0] words_q;
  logic        [ N_DMA-1:0][DRAM_WORD_W-1:0] cur_dram_q;
  logic        [ N_DMA-1:0][SMEM_WORD_W-1:0] cur_shared_q;
  logic        [ N_DMA-1:0][DMA_WORDS_W-1:0] remain_q;
  logic        [ N_DMA-1:0]                  done_q;
  logic        [ N_DMA-1:0]                  err_q;
  logic        [ N_DMA-1:0][            2:0] cause_q;
  logic        [ N_DMA-1:0][     REG_DW-1:0] err_addr_q;
  logic        [ N_DMA-1:0]                  pending_q;
  logic        [ N_DMA-1:0]                  fail_q;
  logic        [ N_DMA-1:0][            2:0] fail_cause_q;
  logic        [ N_DMA-1:0][     REG_DW-1:0] fail_addr_q;
  logic        [ N_DMA-1:0][     LINE_W-1:0] claim_first_q;
  logic        [ N_DMA-1:0][     LINE_W-1:0] xfer_first_q;
  logic        [ N_DMA-1:0][     LINE_W-1:0] xfer_last_q;
  logic        [ N_DMA-1:0][      N_DMA-1:0] after_q;
  logic        [ N_DMA-1:0]                  hold_q;

  // ==========================================================================
  // Host access decode
  // ==========================================================================
  logic                                      acc_valid;
  logic                                      acc_write;
  logic                                      hit_chan;
  logic                                      hit_irq;
  chan_t                                     acc_chan;
  logic        [       3:0]                  acc_reg;
  logic        [REG_DW-1:0]                  byte_mask;
  logic        [REG_DW-1:0]                  rdata;
  logic                                      acc_err;
  logic                                      chan_busy;

  assign acc_valid = dma_reg.req_valid;
  assign acc_write = dma_reg.req_write;
  assign acc_chan  = dma_reg.req_addr[7:6];
  assign acc_reg   = dma_reg.req_addr[5:2];
  assign hit_chan  = (dma_reg.req_addr[11:8] == '0) && (acc_reg <= R_ERR_ADDR);
  assign hit_irq   = (dma_reg.req_addr[11:2] == DMA_IRQ_OFS[11:2]);
  assign chan_busy = (state_q[acc_chan] != CH_IDLE);

  always_comb begin
    for (int unsigned b = 0; b < REG_DW / 8; b++) begin
      byte_mask[b*8+:8] = {8{dma_reg.req_wstrb[b]}};
    end
  end

  function automatic logic [REG_DW-1:0] merge(
      logic [REG_DW-1:0] old_value, logic [REG_DW-1:0] new_value, logic [REG_DW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  always_comb begin
    rdata   = '0;
    acc_err = 1'b0;
    if (hit_irq) begin
      rdata[N_DMA-1:0] = pending_q;
    end else if (!hit_chan) begin
      acc_err = 1'b1;
    end else begin
      unique case (acc_reg)
        R_CONFIG: begin
          rdata[PART_W-1:0] = cfg_part_q[acc_chan];
          rdata[DIR_BIT]    = cfg_dir_q[acc_chan];
          acc_err           = acc_write && chan_busy;
        end
        R_DRAM_OFS: begin
          rdata   = {dram_word_q[acc_chan], 6'd0};
          acc_err = acc_write && chan_busy;
        end
        R_SHARED_OFS: begin
          rdata   = REG_DW'({shared_word_q[acc_chan], 6'd0});
          acc_err = acc_write && chan_busy;
        end
        R_WORDS: begin
          rdata   = REG_DW'(words_q[acc_chan]);
          acc_err = acc_write && chan_busy;
        end
        R_CTRL: begin
          acc_err = acc_write && chan_busy && dma_reg.req_wdata[0] && dma_reg.req_wstrb[0];
        end
        R_STATUS: begin
          rdata[0]   = chan_busy;
          rdata[1]   = done_q[acc_chan];
          rdata[2]   = err_q[acc_chan];
          rdata[6:4] = cause_q[acc_chan];
          rdata[8]   = hold_i[acc_chan];
        end
        R_ERR_ADDR: rdata = err_addr_q[acc_chan];
        default:    acc_err = 1'b1;
      endcase
    end
  end

  logic             do_write;
  logic [N_DMA-1:0] start;
  logic [N_DMA-1:0] irq_clear;

  assign do_write = acc_valid && acc_write && !acc_err;

  always_comb begin
    start     = '0;
    irq_clear = '0;
    if (do_write && hit_chan && acc_reg == R_CTRL && dma_reg.req_wstrb[0]
        && dma_reg.req_wdata[0]) begin
      start[acc_chan] = 1'b1;
    end
    if (do_write && hit_irq && dma_reg.req_wstrb[0]) begin
      irq_clear = dma_reg.req_wdata[N_DMA-1:0];
    end
  end

  // One-cycle answer
  logic              rsp_valid_q;
  logic [REG_DW-1:0] rsp_rdata_q;
  logic              rsp_err_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_valid_q <= acc_valid;
      if (acc_valid) begin
        rsp_err_q   <= acc_err;
        rsp_rdata_q <= (acc_write || acc_err) ? '0 : rdata;
      end
    end
  end

  assign dma_reg.req_ready = rst_ni;
  assign dma_reg.rsp_valid = rsp_valid_q;
  assign dma_reg.rsp_rdata = rsp_rdata_q;
  assign dma_reg.rsp_err   = rsp_err_q;

  // ==========================================================================
  // Commit hold
  // ==========================================================================
  // The hold arrives late from the partition controller, so the step choice
  // and the acceptance use it one cycle later.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_i;
    end
  end

  // ==========================================================================
  // Bounds check
  // ==========================================================================
  // Limits are counted in 64-byte words. A DRAM window below one word holds
  // nothing, so its limit is zero.
  logic [N_DMA-1:0] bounds_ok;

  // The check reads only the valid, enable and size fields of an entry
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int unsigned c = 0; c < N_DMA; c++) begin
      part_cfg_t        entry;
      logic      [32:0] dram_limit;
      logic      [32:0] dram_end;
      logic      [19:0] shared_limit;
      logic      [19:0] shared_end;
      entry = part_i[cfg_part_q[c]];
      dram_limit   = (entry.dram_log2 >= DRAM_LOG2_W'(WORD_OFS_W))
                   ? (33'd1 << (entry.dram_log2 - DRAM_LOG2_W'(WORD_OFS_W))) : '0;
      dram_end = 33'(dram_word_q[c]) + 33'(words_q[c]);
      shared_limit = 20'(BANK_ROWS) << entry.bank_log2;
      shared_end = 20'(shared_word_q[c]) + 20'(words_q[c]);
      bounds_ok[c] = entry.valid && entry.dram_en && (dram_end <= dram_limit)
                   && (shared_end <= shared_limit);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Transfer order
  // ==========================================================================
  // A transfer is accepted in its first running cycle. From then on the
  // lines it has not handed to the mover are claimed against tile requests,
  // and a later transfer that overlaps it on a DRAM line, or on a shared word
  // of the same partition, hands out no step until it has finished. Channels
  // starting in the same cycle are taken in channel order.
  logic [N_DMA-1:0]             finish;
  logic [N_DMA-1:0]             enter;
  logic [N_DMA-1:0][LINE_W-1:0] enter_first;
  logic [N_DMA-1:0][LINE_W-1:0] enter_last;
  logic [N_DMA-1:0][ N_DMA-1:0] enter_after;

  // Only the DRAM base of an entry is read here
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int unsigned c = 0; c < N_DMA; c++) begin
      part_cfg_t entry;
      entry = part_i[cfg_part_q[c]];
      enter[c] = (state_q[c] == CH_WAIT) && !hold_q[c] && bounds_ok[c] && (words_q[c] != '0);
      enter_first[c] = LINE_W'(entry.dram_base[AXI_AW-1:WORD_OFS_W]) + LINE_W'(dram_word_q[c]);
      enter_last[c] = enter_first[c] + LINE_W'(words_q[c]) - LINE_W'(1);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned c = 0; c < N_DMA; c++) begin
      enter_after[c] = '0;
      for (int unsigned d = 0; d < N_DMA; d++) begin
        logic                 older;
        logic [   LINE_W-1:0] first;
        logic [   LINE_W-1:0] last;
        logic [SMEM_WORD_W:0] shared_end_c;
        logic [SMEM_WORD_W:0] shared_end_d;
        logic                 dram_hit;
        logic                 shared_hit;
        older = (d != c) && (((state_q[d] == CH_RUN) && !finish[d]) || (enter[d] && d < c));
        first = (state_q[d] == CH_RUN) ? xfer_first_q[d] : enter_first[d];
        last = (state_q[d] == CH_RUN) ? xfer_last_q[d] : enter_last[d];
        shared_end_c = (SMEM_WORD_W + 1)'(shared_word_q[c]) + (SMEM_WORD_W + 1)'(words_q[c]);
        shared_end_d = (SMEM_WORD_W + 1)'(shared_word_q[d]) + (SMEM_WORD_W + 1)'(words_q[d]);
        dram_hit = (cfg_dir_q[c] || cfg_dir_q[d])
                   && (enter_first[c] <= last) && (first <= enter_last[c]);
        shared_hit = (!cfg_dir_q[c] || !cfg_dir_q[d]) && (cfg_part_q[c] == cfg_part_q[d])
                     && ((SMEM_WORD_W + 1)'(shared_word_q[c]) < shared_end_d)
                     && ((SMEM_WORD_W + 1)'(shared_word_q[d]) < shared_end_c);
        enter_after[c][d] = older && (dram_hit || shared_hit);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < N_DMA; c++) begin
      claim_o[c]         = (state_q[c] == CH_RUN) && (remain_q[c] != '0) && !fail_q[c];
      claim_to_dram_o[c] = cfg_dir_q[c];
    end
  end

  assign claim_first_o = claim_first_q;
  assign claim_last_o  = xfer_last_q;

  // ==========================================================================
  // Step selection
  // ==========================================================================
  logic  [N_DMA-1:0] eligible;
  logic              pick_valid;
  chan_t             pick;
  logic              step_take;
  // The arbiter index is used, its one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [N_DMA-1:0] pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned c = 0; c < N_DMA; c++) begin
      eligible[c] = (state_q[c] == CH_RUN) && !hold_q[c] && !halt_i[c] && !fail_q[c]
                    && (remain_q[c] != '0) && (after_q[c] == '0);
    end
  end

  jv_rr_arb #(
      .N(N_DMA)
  ) u_step_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible),
      .advance_i    (step_take),
      .grant_o      (pick_onehot),
      .grant_idx_o  (pick),
      .grant_valid_o(pick_valid)
  );

  // Partition id, valid and size fields are not needed by the mover
  /* verilator lint_off UNUSEDSIGNAL */
  part_cfg_t                   pick_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [     AXI_AW-1:0] pick_addr;
  logic      [            6:0] to_page;
  logic      [DMA_WORDS_W-1:0] step_words;

  assign pick_entry = part_i[cfg_part_q[pick]];
  assign pick_addr  = pick_entry.dram_base + AXI_AW'({cur_dram_q[pick], 6'd0});
  assign to_page    = 7'd64 - 7'(pick_addr[11:6]);

  always_comb begin
    step_words = remain_q[pick];
    if (step_words > DMA_WORDS_W'(DMA_BURST_WORDS)) begin
      step_words = DMA_WORDS_W'(DMA_BURST_WORDS);
    end
    if (step_words > DMA_WORDS_W'(to_page)) begin
      step_words = DMA_WORDS_W'(to_page);
    end
  end

  always_comb begin
    step_o             = '0;
    step_o.chan        = pick;
    step_o.to_dram     = cfg_dir_q[pick];
    step_o.part        = cfg_part_q[pick];
    step_o.addr        = pick_addr;
    step_o.dram_word   = cur_dram_q[pick];
    step_o.shared_word = cur_shared_q[pick];
    step_o.words       = 4'(step_words);
    step_o.bank_log2   = pick_entry.bank_log2;
    step_o.bank_list   = pick_entry.bank_list;
  end

  assign step_valid_o = rst_ni && pick_valid;
  assign step_take    = step_valid_o && step_ready_i;

  // ==========================================================================
  // Channel sequence
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < N_DMA; c++) begin
        state_q[c] <= CH_IDLE;
      end
      cfg_part_q    <= '0;
      cfg_dir_q     <= '0;
      dram_word_q   <= '0;
      shared_word_q <= '0;
      words_q       <= '0;
      cur_dram_q    <= '0;
      cur_shared_q  <= '0;
      remain_q      <= '0;
      done_q        <= '0;
      err_q         <= '0;
      cause_q       <= '0;
      err_addr_q    <= '0;
      pending_q     <= '0;
      fail_q        <= '0;
      fail_cause_q  <= '0;
      fail_addr_q   <= '0;
      claim_first_q <= '0;
      xfer_first_q  <= '0;
      xfer_last_q   <= '0;
      after_q       <= '0;
    end else begin
      // Host writes. Only the field bits of each merged word are stored.
      /* verilator lint_off UNUSEDSIGNAL */
      if (do_write && hit_chan) begin
        unique case (acc_reg)
          R_CONFIG: begin
            logic [REG_DW-1:0] value;
            value = merge({23'd0, cfg_dir_q[acc_chan], 5'd0, cfg_part_q[acc_chan]},
                          dma_reg.req_wdata, byte_mask);
            cfg_part_q[acc_chan] <= value[PART_W-1:0];
            cfg_dir_q[acc_chan]  <= value[DIR_BIT];
          end
          R_DRAM_OFS: begin
            logic [REG_DW-1:0] value;
            value = merge({dram_word_q[acc_chan], 6'd0}, dma_reg.req_wdata, byte_mask);
            dram_word_q[acc_chan] <= value[REG_DW-1:WORD_OFS_W];
          end
          R_SHARED_OFS: begin
            logic [REG_DW-1:0] value;
            value = merge(REG_DW'({shared_word_q[acc_chan], 6'd0}), dma_reg.req_wdata, byte_mask);
            shared_word_q[acc_chan] <= value[SMEM_WORD_W+WORD_OFS_W-1:WORD_OFS_W];
          end
          R_WORDS: begin
            logic [REG_DW-1:0] value;
            value = merge(REG_DW'(words_q[acc_chan]), dma_reg.req_wdata, byte_mask);
            words_q[acc_chan] <= value[DMA_WORDS_W-1:0];
          end
          default: ;
        endcase
      end
      /* verilator lint_on UNUSEDSIGNAL */

      for (int unsigned c = 0; c < N_DMA; c++) begin
        unique case (state_q[c])
          CH_IDLE: begin
            if (start[c]) begin
              state_q[c]    <= CH_WAIT;
              done_q[c]     <= 1'b0;
              err_q[c]      <= 1'b0;
              cause_q[c]    <= DMA_CAUSE_NONE;
              err_addr_q[c] <= '0;
            end
          end
          CH_WAIT: begin
            if (!hold_q[c]) begin
              cur_dram_q[c]    <= dram_word_q[c];
              cur_shared_q[c]  <= shared_word_q[c];
              remain_q[c]      <= words_q[c];
              claim_first_q[c] <= enter_first[c];
              xfer_first_q[c]  <= enter_first[c];
              xfer_last_q[c]   <= enter_last[c];
              after_q[c]       <= enter_after[c];
              if (!bounds_ok[c]) begin
                state_q[c] <= CH_IDLE;
                err_q[c]   <= 1'b1;
                cause_q[c] <= DMA_CAUSE_BOUNDS;
              end else if (words_q[c] == '0) begin
                state_q[c] <= CH_IDLE;
                done_q[c]  <= 1'b1;
              end else begin
                state_q[c] <= CH_RUN;
              end
            end
          end
          CH_RUN: begin
            if (step_take && pick == chan_t'(c)) begin
              cur_dram_q[c]    <= cur_dram_q[c] + DRAM_WORD_W'(step_words);
              cur_shared_q[c]  <= cur_shared_q[c] + SMEM_WORD_W'(step_words);
              remain_q[c]      <= remain_q[c] - step_words;
              claim_first_q[c] <= claim_first_q[c] + LINE_W'(step_words);
            end
            if (result_valid_i && result_i.chan == chan_t'(c)
                && result_i.cause != DMA_CAUSE_NONE && !fail_q[c]) begin
              fail_q[c]       <= 1'b1;
              fail_cause_q[c] <= result_i.cause;
              fail_addr_q[c]  <= result_i.err_addr;
            end
            if (finish[c]) begin
              state_q[c]    <= CH_IDLE;
              fail_q[c]     <= 1'b0;
              done_q[c]     <= !fail_q[c];
              err_q[c]      <= fail_q[c];
              cause_q[c]    <= fail_q[c] ? fail_cause_q[c] : DMA_CAUSE_NONE;
              err_addr_q[c] <= fail_q[c] ? fail_addr_q[c] : '0;
            end
          end
          default: state_q[c] <= CH_IDLE;
        endcase
      end

      // Finished transfers release the ones behind them
      for (int unsigned c = 0; c < N_DMA; c++) begin
        if (state_q[c] == CH_RUN) begin
          after_q[c] <= after_q[c] & ~finish;
        end
      end

      // A new completion wins over a clear in the same cycle
      pending_q <= (pending_q & ~irq_clear) | finish;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < N_DMA; c++) begin
      finish[c] = 1'b0;
      if (state_q[c] == CH_WAIT && !hold_q[c] && (!bounds_ok[c] || words_q[c] == '0)) begin
        finish[c] = 1'b1;
      end
      // Every slot of the channel has reported, so a result cannot be
      // pending in this cycle
      if (state_q[c] == CH_RUN && !chan_busy_i[c] && !(step_take && pick == chan_t'(c))
          && (remain_q[c] == '0 || fail_q[c])) begin
        finish[c] = 1'b1;
      end
    end
  end

  assign irq_o = |finish;

  always_comb begin
    for (int unsigned c = 0; c < N_DMA; c++) begin
      run_o[c] = (state_q[c] == CH_RUN);
    end
  end
  // A channel is not reported idle in the first cycle of a hold, because it
  // can still take a step in that cycle under the registered hold
  assign idle_o = ~chan_busy_i & (hold_q | ~hold_i);
  assign part_o = cfg_part_q;

endmodule
