// ============================================================================
// jv_vseq_sb.sv : Sequencer scoreboard and register hazard masks
// ============================================================================

module jv_vseq_sb
  import jv_vec_pkg::*;
  import jv_vseq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,

    // Allocation
    input  logic                           alloc_i,
    input  logic [VID_W-1:0]               alloc_id_i,
    input  vinstr_t                        alloc_instr_i,
    input  logic [N_VREGS-1:0]             alloc_relayout_i,
    input  logic                           alloc_post_i,

    // Progress events
    input  logic                           arith_fire_i,
    input  logic [VID_W-1:0]               arith_id_i,
    input  logic                           arith_last_i,
    input  logic                           wb_valid_i,
    input  logic [VID_W-1:0]               wb_id_i,
    input  logic                           wb_last_i,
    input  logic                           xl_fire_i,
    input  logic [VID_W-1:0]               xl_id_i,
    input  logic                           xl_done_i,
    input  logic [VID_W-1:0]               xl_done_id_i,
    input  logic                           rl_done_i,
    input  logic [VID_W-1:0]               rl_done_id_i,
    input  logic [VREG_W-1:0]              rl_done_reg_i,
    input  logic                           mem_fire_i,
    input  logic [VID_W-1:0]               mem_id_i,
    input  logic                           lw_gnt_i,
    input  logic [VID_W-1:0]               lw_id_i,
    input  logic [VREG_W-1:0]              lw_reg_i,
    input  logic                           mem_done_i,
    input  logic [VID_W-1:0]               mem_done_id_i,
    input  logic                           chk_i,

    // Entries
    output vinstr_t                        entry_o        [SB_DEPTH],
    output logic    [SB_DEPTH-1:0]         entry_valid_o,
    output logic    [SB_DEPTH-1:0]         entry_sent_o,
    output logic    [CNT_W-1:0]            entry_issued_o [SB_DEPTH],
    output logic    [CNT_W-1:0]            entry_written_o[SB_DEPTH],
    output logic    [N_VREGS-1:0]          entry_rl_o     [SB_DEPTH],
    output logic    [SB_DEPTH-1:0]         entry_post_o,

    // Registers an entry may not yet read, or not yet write
    output logic    [N_VREGS-1:0]          busy_w_o       [SB_DEPTH],
    output logic    [N_VREGS-1:0]          busy_r_o       [SB_DEPTH],
    output logic    [N_VREGS-1:0]          busy_all_w_o,
    output logic    [N_VREGS-1:0]          busy_all_r_o,

    // Oldest instruction not yet issued in each group
    output logic                           arith_sel_valid_o,
    output logic    [VID_W-1:0]            arith_sel_o,
    output logic                           mem_sel_valid_o,
    output logic    [VID_W-1:0]            mem_sel_o
);

  // ==========================================================================
  // Entry state
  // ==========================================================================
  vinstr_t            instr_q   [SB_DEPTH];
  logic [SB_DEPTH-1:0] valid_q;
  logic [SB_DEPTH-1:0] issued_q;
  logic [SB_DEPTH-1:0] done_q;
  logic [SB_DEPTH-1:0] chk_wait_q;
  logic [CNT_W-1:0]   rd_cnt_q  [SB_DEPTH];
  logic [CNT_W-1:0]   wr_cnt_q  [SB_DEPTH];
  logic [N_VREGS-1:0] rl_q      [SB_DEPTH];
  logic [SB_DEPTH-1:0] post_q;
  logic [SB_DEPTH-1:0] older_q  [SB_DEPTH];

  logic [SB_DEPTH-1:0] retire;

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
        chk_wait_q[e] <= (alloc_instr_i.cls inside {CL_LOAD, CL_STORE}) &&
                         !alloc_instr_i.range_ok;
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
      if (alloc_i && alloc_id_i == VID_W'(e)) instr_q[e] <= alloc_instr_i;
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
  logic [N_VREGS-1:0] pend_w [SB_DEPTH];
  logic [N_VREGS-1:0] pend_r [SB_DEPTH];

  function automatic logic [CNT_W-1:0] progress(logic [CNT_W-1:0] count, logic [1:0] shift,
                                                logic [CNT_W-1:0] regs);
    return min_regs(count >> shift, regs);
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      vinstr_t            entry;
      logic [N_VREGS-1:0] dst_all;
      logic [N_VREGS-1:0] dst_done;
      logic [N_VREGS-1:0] src_all;
      logic [N_VREGS-1:0] src_done;
      entry    = instr_q[e];
      dst_all  = entry.dst.used ? group_mask(entry.dst.base, entry.dst.regs) : '0;
      src_all  = (entry.src1.used ? group_mask(entry.src1.base, entry.src1.regs) : '0) |
                 (entry.src2.used ? group_mask(entry.src2.base, entry.src2.regs) : '0) |
                 (entry.srcd.used ? group_mask(entry.srcd.base, entry.srcd.regs) : '0) |
                 N_VREGS'(entry.v0_rd);
      dst_done = '0;
      src_done = '0;

      unique case (entry.cls)
        CL_ARITH: begin
          dst_done = group_mask(entry.dst.base, progress(wr_cnt_q[e], entry.shd, entry.dst.regs));
          src_done = (entry.src1.used ?
                      group_mask(entry.src1.base, progress(rd_cnt_q[e], entry.sh1, entry.src1.regs)) : '0) |
                     (entry.src2.used ?
                      group_mask(entry.src2.base, progress(rd_cnt_q[e], entry.sh2, entry.src2.regs)) : '0) |
                     (entry.srcd.used ?
                      group_mask(entry.srcd.base, progress(rd_cnt_q[e], entry.shd, entry.srcd.regs)) : '0);
          // The lanes may sample v0 late in the pipeline, so a younger write
          // of v0 waits for the last write-back
          src_done[0] = src_done[0] && !entry.v0_rd;
        end
        CL_LOAD: begin
          dst_done    = group_mask(entry.dst.base, wr_cnt_q[e]);
          src_done[0] = issued_q[e];
        end
        CL_STORE: begin
          src_done[0] = issued_q[e];
        end
        default: ;
      endcase

      if (done_q[e]) begin
        dst_done = '1;
        src_done = '1;
      end

      pend_w[e] = valid_q[e] ? ((dst_all & ~dst_done) | rl_q[e] | N_VREGS'(post_q[e])) : '0;
      pend_r[e] = valid_q[e] ? (src_all & ~src_done) : '0;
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
