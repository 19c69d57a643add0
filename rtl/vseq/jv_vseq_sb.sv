// ============================================================================
// jv_vseq_sb.sv : Sequencer scoreboard and register hazard masks
// ============================================================================

module jv_vseq_sb
  import jv_vec_pkg::*;
  import jv_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input logic                  alloc_i,
    input logic    [  VID_W-1:0] alloc_id_i,
    input ventry_t               alloc_entry_i,
    input logic                  alloc_check_i,
    input logic    [N_VREGS-1:0] alloc_relayout_i,
    input logic                  alloc_post_i,

    // Progress events
    input logic              arith_fire_i,
    input logic [ VID_W-1:0] arith_id_i,
    input logic              arith_last_i,
    input logic              wb_valid_i,
    input logic [ VID_W-1:0] wb_id_i,
    input logic              wb_last_i,
    input logic              xl_fire_i,
    input logic [ VID_W-1:0] xl_id_i,
    input logic              xl_done_i,
    input logic [ VID_W-1:0] xl_done_id_i,
    input logic              rl_done_i,
    input logic [ VID_W-1:0] rl_done_id_i,
    input logic [VREG_W-1:0] rl_done_reg_i,
    input logic              mem_fire_i,
    input logic [ VID_W-1:0] mem_id_i,
    input logic              lw_gnt_i,
    input logic [ VID_W-1:0] lw_id_i,
    input logic [VREG_W-1:0] lw_reg_i,
    input logic              mem_done_i,
    input logic [ VID_W-1:0] mem_done_id_i,
    input logic              chk_i,

    // Entries
    output ventry_t                entry_o        [SB_DEPTH],
    output logic    [SB_DEPTH-1:0] entry_valid_o,
    output logic    [SB_DEPTH-1:0] entry_sent_o,
    output logic    [   CNT_W-1:0] entry_issued_o [SB_DEPTH],
    output logic    [   CNT_W-1:0] entry_written_o[SB_DEPTH],
    output logic    [ N_VREGS-1:0] entry_rl_o     [SB_DEPTH],
    output logic    [SB_DEPTH-1:0] entry_post_o,

    // Registers an entry may not yet read, or not yet write
    output logic [N_VREGS-1:0] busy_w_o    [SB_DEPTH],
    output logic [N_VREGS-1:0] busy_r_o    [SB_DEPTH],
    output logic [N_VREGS-1:0] busy_all_w_o,
    output logic [N_VREGS-1:0] busy_all_r_o,

    // Oldest instruction not yet issued in each group
    output logic             arith_sel_valid_o,
    output logic [VID_W-1:0] arith_sel_o,
    output logic             mem_sel_valid_o,
    output logic [VID_W-1:0] mem_sel_o
);

  // ==========================================================================
  // Entry state
  // ==========================================================================
  ventry_t                instr_q    [SB_DEPTH];
  logic    [SB_DEPTH-1:0] valid_q;
  logic    [SB_DEPTH-1:0] issued_q;
  logic    [SB_DEPTH-1:0] done_q;
  logic    [SB_DEPTH-1:0] chk_wait_q;
  logic    [   CNT_W-1:0] rd_cnt_q   [SB_DEPTH];
  logic    [   CNT_W-1:0] wr_cnt_q   [SB_DEPTH];
  logic    [ N_VREGS-1:0] rl_q       [SB_DEPTH];
  logic    [SB_DEPTH-1:0] post_q;
  logic    [SB_DEPTH-1:0] older_q    [SB_DEPTH];

  logic    [SB_DEPTH-1:0] retire;

  for (genvar e = 0; e < SB_DEPTH; e++) begin : g_entry
    logic [CNT_W-1:0] lw_offset;

    assign lw_offset = CNT_W'(lw_reg_i - instr_q[e].dst.base);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_q[e]    <= 1'b0;
        issued_q[e]   <= 1'b0;
        done_q[e]     <= 1'b0;
        chk_wait_q[e] <= 1'b0;
        rd_cnt_q[e]   <= '0;
        wr_cnt_q[e]   <= '0;
        rl_q[e]       <= '0;
        post_q[e]     <= 1'b0;
      end else if (alloc_i && alloc_id_i == VID_W'(e)) begin
        valid_q[e]    <= 1'b1;
        issued_q[e]   <= 1'b0;
        done_q[e]     <= 1'b0;
        chk_wait_q[e] <= alloc_check_i;
        rd_cnt_q[e]   <= '0;
        wr_cnt_q[e]   <= '0;
        rl_q[e]       <= alloc_relayout_i;
        post_q[e]     <= alloc_post_i;
      end else if (valid_q[e]) begin
        // Lane issue and write-back
        if (arith_fire_i && arith_id_i == VID_W'(e)) begin
          rd_cnt_q[e] <= rd_cnt_q[e] + 1'b1;
          if (arith_last_i) issued_q[e] <= 1'b1;
        end
        if (wb_valid_i && wb_id_i == VID_W'(e)) begin
          wr_cnt_q[e] <= wr_cnt_q[e] + 1'b1;
          if (wb_last_i) done_q[e] <= 1'b1;
        end

        // Cross-lane unit
        if (xl_fire_i && xl_id_i == VID_W'(e)) issued_q[e] <= 1'b1;
        if (xl_done_i && xl_done_id_i == VID_W'(e)) done_q[e] <= 1'b1;
        // The relayout of v0 into the mask layout always completes before
        // the one back to the data layout
        if (rl_done_i && rl_done_id_i == VID_W'(e)) begin
          if (rl_q[e][rl_done_reg_i]) begin
            rl_q[e][rl_done_reg_i] <= 1'b0;
          end else if (rl_done_reg_i == '0) begin
            post_q[e] <= 1'b0;
          end
        end

        // Load-store unit. A load writes its registers in order, so a grant
        // on offset k means the registers below k are complete.
        if (mem_fire_i && mem_id_i == VID_W'(e)) issued_q[e] <= 1'b1;
        if (lw_gnt_i && lw_id_i == VID_W'(e) && instr_q[e].chain_wr &&
            lw_offset > wr_cnt_q[e]) begin
          wr_cnt_q[e] <= lw_offset;
        end
        if (mem_done_i && mem_done_id_i == VID_W'(e)) done_q[e] <= 1'b1;
        if (chk_i) chk_wait_q[e] <= 1'b0;

        if (retire[e]) valid_q[e] <= 1'b0;
      end
    end

    // Relayouts may still be queued for an entry that is otherwise complete
    assign retire[e] = valid_q[e] && done_q[e] && !chk_wait_q[e] && (rl_q[e] == '0) && !post_q[e];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      if (alloc_i && alloc_id_i == VID_W'(e)) instr_q[e] <= alloc_entry_i;
    end
  end

  // Age matrix: older_q[k][e] is set when k was in flight as e was allocated
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < SB_DEPTH; e++) older_q[e] <= '0;
    end else if (alloc_i) begin
      for (int unsigned k = 0; k < SB_DEPTH; k++) begin
        older_q[k][alloc_id_i] <= valid_q[k] && !retire[k] && (VID_W'(k) != alloc_id_i);
        if (VID_W'(k) == alloc_id_i) older_q[k] <= '0;
      end
    end
  end

  // ==========================================================================
  // Pending reads and writes of every entry
  // ==========================================================================
  // Each entry keeps the registers it has still to read and to write, set at
  // allocation and cleared as it progresses. One group mask per kind of event
  // is shared by all entries.
  logic [N_VREGS-1:0] left_w_q[SB_DEPTH];
  logic [N_VREGS-1:0] left_r_q[SB_DEPTH];
  logic [N_VREGS-1:0] pend_w  [SB_DEPTH];
  logic [N_VREGS-1:0] pend_r  [SB_DEPTH];

  function automatic logic [CNT_W-1:0] progress(logic [CNT_W-1:0] count, logic [1:0] shift,
                                                logic [CNT_W-1:0] regs);
    return min_regs(count >> shift, regs);
  endfunction

  function automatic logic [N_VREGS-1:0] span_mask(vspan_t span);
    return span.used ? group_mask(span.base, span.regs) : '0;
  endfunction

  function automatic logic [N_VREGS-1:0] span_done(vspan_t span, logic [CNT_W-1:0] count,
                                                   logic [1:0] shift);
    return span.used ? group_mask(span.base, progress(count, shift, span.regs)) : '0;
  endfunction

  // Allocation
  logic [N_VREGS-1:0] alloc_w;
  logic [N_VREGS-1:0] alloc_r;

  assign alloc_w = span_mask(alloc_entry_i.dst);
  assign alloc_r = span_mask(
      alloc_entry_i.src1
  ) | span_mask(
      alloc_entry_i.src2
  ) | span_mask(
      alloc_entry_i.srcd
  ) | N_VREGS'(alloc_entry_i.v0_rd);

  // Lane write-back of one element group
  vspan_t               wb_dst;
  logic   [        1:0] wb_shift;
  logic   [N_VREGS-1:0] wb_done;

  assign wb_dst   = instr_q[wb_id_i].dst;
  assign wb_shift = instr_q[wb_id_i].shd;
  assign wb_done  = span_done(wb_dst, wr_cnt_q[wb_id_i] + 1'b1, wb_shift);

  // Lane issue of one element group. The lanes may sample v0 late in the
  // pipeline, so a younger write of v0 waits for the last write-back.
  logic [  CNT_W-1:0] issue_count;
  logic [N_VREGS-1:0] issue_done;

  assign issue_count = rd_cnt_q[arith_id_i] + 1'b1;

  always_comb begin
    issue_done = span_done(instr_q[arith_id_i].src1, issue_count, instr_q[arith_id_i].sh1) |
        span_done(instr_q[arith_id_i].src2, issue_count, instr_q[arith_id_i].sh2) |
        span_done(instr_q[arith_id_i].srcd, issue_count, instr_q[arith_id_i].shd);
    issue_done[0] = issue_done[0] && !instr_q[arith_id_i].v0_rd;
  end

  // Load write grant on register offset k: the registers below k are complete
  logic [ VREG_W-1:0] lw_base;
  logic [N_VREGS-1:0] lw_done;

  assign lw_base = instr_q[lw_id_i].dst.base;
  assign lw_done = group_mask(lw_base, CNT_W'(lw_reg_i - lw_base));

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      if (alloc_i && alloc_id_i == VID_W'(e)) begin
        left_w_q[e] <= alloc_w;
        left_r_q[e] <= alloc_r;
      end else begin
        if (wb_valid_i && wb_id_i == VID_W'(e)) left_w_q[e] <= left_w_q[e] & ~wb_done;
        if (lw_gnt_i && lw_id_i == VID_W'(e) && instr_q[e].chain_wr) begin
          left_w_q[e] <= left_w_q[e] & ~lw_done;
        end
        if (arith_fire_i && arith_id_i == VID_W'(e)) left_r_q[e] <= left_r_q[e] & ~issue_done;
        if (mem_fire_i && mem_id_i == VID_W'(e)) left_r_q[e][0] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      pend_w[e] = '0;
      pend_r[e] = '0;
      if (valid_q[e]) begin
        pend_w[e] = (done_q[e] ? '0 : left_w_q[e]) | rl_q[e] | N_VREGS'(post_q[e]);
        pend_r[e] = done_q[e] ? '0 : left_r_q[e];
      end
    end
  end

  // Every entry is older than the instruction still in the dispatch stage
  always_comb begin
    busy_all_w_o = '0;
    busy_all_r_o = '0;
    for (int unsigned k = 0; k < SB_DEPTH; k++) begin
      busy_all_w_o = busy_all_w_o | pend_w[k];
      busy_all_r_o = busy_all_r_o | pend_r[k];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      busy_w_o[e] = '0;
      busy_r_o[e] = '0;
      for (int unsigned k = 0; k < SB_DEPTH; k++) begin
        if (older_q[k][e]) begin
          busy_w_o[e] = busy_w_o[e] | pend_w[k];
          busy_r_o[e] = busy_r_o[e] | pend_r[k];
        end
      end
    end
  end

  // ==========================================================================
  // Oldest unissued instruction per group
  // ==========================================================================
  logic [SB_DEPTH-1:0] arith_pend;
  logic [SB_DEPTH-1:0] mem_pend;

  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      arith_pend[e] = valid_q[e] && !issued_q[e] && (instr_q[e].cls inside {CL_ARITH, CL_XL});
      mem_pend[e]   = valid_q[e] && !issued_q[e] && (instr_q[e].cls inside {CL_LOAD, CL_STORE});
    end

    arith_sel_valid_o = 1'b0;
    arith_sel_o       = '0;
    mem_sel_valid_o   = 1'b0;
    mem_sel_o         = '0;
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      logic [SB_DEPTH-1:0] ahead;
      for (int unsigned k = 0; k < SB_DEPTH; k++) ahead[k] = older_q[k][e];
      if (arith_pend[e] && ((ahead & arith_pend) == '0)) begin
        arith_sel_valid_o = 1'b1;
        arith_sel_o       = VID_W'(e);
      end
      if (mem_pend[e] && ((ahead & mem_pend) == '0)) begin
        mem_sel_valid_o = 1'b1;
        mem_sel_o       = VID_W'(e);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      entry_o[e]         = instr_q[e];
      entry_issued_o[e]  = rd_cnt_q[e];
      entry_written_o[e] = wr_cnt_q[e];
      entry_rl_o[e]      = rl_q[e];
    end
  end

  assign entry_post_o  = post_q;

  assign entry_valid_o = valid_q;
  assign entry_sent_o  = issued_q;

endmodule
