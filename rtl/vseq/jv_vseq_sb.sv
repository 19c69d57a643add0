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
    input logic               arith_fire_i,
    input logic [  VID_W-1:0] arith_id_i,
    input logic               arith_last_i,
    input logic               wb_valid_i,
    input logic [  VID_W-1:0] wb_id_i,
    input logic               wb_last_i,
    input logic               xl_fire_i,
    input logic [  VID_W-1:0] xl_id_i,
    input logic               xl_done_i,
    input logic [  VID_W-1:0] xl_done_id_i,
    input logic               rl_done_i,
    input logic [  VID_W-1:0] rl_done_id_i,
    input logic [ VREG_W-1:0] rl_done_reg_i,
    input logic               mem_fire_i,
    input logic [  VID_W-1:0] mem_id_i,
    input logic               mem_light_i,
    input logic               lw_gnt_i,
    input logic [  VID_W-1:0] lw_id_i,
    input logic [ VREG_W-1:0] lw_reg_i,
    input logic [N_VREGS-1:0] wr_rel_i,
    input logic               mem_done_i,
    input logic [  VID_W-1:0] mem_done_id_i,
    input logic               chk_i,

    // Entries, selected by the low id bits, and the state of every id
    output ventry_t                  entry_o        [SB_ENTRIES],
    output logic    [  SB_DEPTH-1:0] entry_valid_o,
    output logic    [  SB_DEPTH-1:0] entry_taken_o,
    output logic    [  SB_DEPTH-1:0] entry_sent_o,
    output logic    [     CNT_W-1:0] entry_issued_o [SB_ENTRIES],
    output logic    [     CNT_W-1:0] entry_written_o[SB_ENTRIES],
    output logic    [   N_VREGS-1:0] entry_rl_o     [SB_ENTRIES],
    output logic    [SB_ENTRIES-1:0] entry_post_o,
    output logic    [  SB_DEPTH-1:0] entry_light_o,

    // Registers an entry may not yet read, or not yet write
    output logic [N_VREGS-1:0] busy_w_o    [SB_ENTRIES],
    output logic [N_VREGS-1:0] busy_r_o    [SB_ENTRIES],
    output logic [N_VREGS-1:0] busy_all_w_o,
    output logic [N_VREGS-1:0] busy_all_r_o
);

  typedef logic [ENTRY_W-1:0] entry_t;

  // The upper id bits do not select the entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(logic [VID_W-1:0] id);
    return entry_t'(id);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Id and entry state
  // ==========================================================================
  logic    [  SB_DEPTH-1:0] valid_q;
  logic    [SB_ENTRIES-1:0] held_q;
  logic    [     VID_W-1:0] owner_q      [SB_ENTRIES];
  logic    [SB_ENTRIES-1:0] light_q;
  ventry_t                  instr_q      [SB_ENTRIES];
  logic    [SB_ENTRIES-1:0] issued_q;
  logic    [SB_ENTRIES-1:0] done_q;
  logic    [SB_ENTRIES-1:0] chk_wait_q;
  logic    [     CNT_W-1:0] rd_cnt_q     [SB_ENTRIES];
  logic    [     CNT_W-1:0] wr_cnt_q     [SB_ENTRIES];
  logic    [   N_VREGS-1:0] rl_q         [SB_ENTRIES];
  logic    [SB_ENTRIES-1:0] post_q;
  logic    [SB_ENTRIES-1:0] older_q      [SB_ENTRIES];

  logic    [SB_ENTRIES-1:0] entry_retire;
  logic    [  SB_DEPTH-1:0] retire;
  logic    [SB_ENTRIES-1:0] hand_off;
  logic    [SB_ENTRIES-1:0] sent_light;
  logic    [  SB_DEPTH-1:0] owns;

  // A remote unit-stride load that passed the range check gives up its entry
  // once sent. Its pending writes then live in load_w_q until the unit
  // releases them.
  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      owns[i] = held_q[entry_of(VID_W'(i))] && (owner_q[entry_of(VID_W'(i))] == VID_W'(i));
    end
  end

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_entry
    logic [CNT_W-1:0] lw_offset;
    logic             done_here;

    assign lw_offset = CNT_W'(lw_reg_i - instr_q[e].dst.base);
    assign done_here = mem_done_i && (mem_done_id_i == owner_q[e]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_q[e]     <= 1'b0;
        owner_q[e]    <= '0;
        light_q[e]    <= 1'b0;
        issued_q[e]   <= 1'b0;
        done_q[e]     <= 1'b0;
        chk_wait_q[e] <= 1'b0;
        rd_cnt_q[e]   <= '0;
        wr_cnt_q[e]   <= '0;
        rl_q[e]       <= '0;
        post_q[e]     <= 1'b0;
      end else if (alloc_i && entry_of(alloc_id_i) == ENTRY_W'(e)) begin
        held_q[e]     <= 1'b1;
        owner_q[e]    <= alloc_id_i;
        light_q[e]    <= 1'b0;
        issued_q[e]   <= 1'b0;
        done_q[e]     <= 1'b0;
        chk_wait_q[e] <= alloc_check_i;
        rd_cnt_q[e]   <= '0;
        wr_cnt_q[e]   <= '0;
        rl_q[e]       <= alloc_relayout_i;
        post_q[e]     <= alloc_post_i;
      end else if (held_q[e]) begin
        // Lane issue and write-back
        if (arith_fire_i && entry_of(arith_id_i) == ENTRY_W'(e)) begin
          rd_cnt_q[e] <= rd_cnt_q[e] + 1'b1;
          if (arith_last_i) issued_q[e] <= 1'b1;
        end
        if (wb_valid_i && entry_of(wb_id_i) == ENTRY_W'(e)) begin
          wr_cnt_q[e] <= wr_cnt_q[e] + 1'b1;
          if (wb_last_i) done_q[e] <= 1'b1;
        end

        // Cross-lane unit
        if (xl_fire_i && entry_of(xl_id_i) == ENTRY_W'(e)) issued_q[e] <= 1'b1;
        if (xl_done_i && entry_of(xl_done_id_i) == ENTRY_W'(e)) done_q[e] <= 1'b1;
        // The relayout of v0 into the mask layout always completes before
        // the one back to the data layout
        if (rl_done_i && entry_of(rl_done_id_i) == ENTRY_W'(e)) begin
          if (rl_q[e][rl_done_reg_i]) begin
            rl_q[e][rl_done_reg_i] <= 1'b0;
          end else if (rl_done_reg_i == '0) begin
            post_q[e] <= 1'b0;
          end
        end

        // Load-store unit. A load that keeps its entry writes its registers
        // in order, so a grant on offset k means the registers below k are
        // complete.
        if (mem_fire_i && entry_of(mem_id_i) == ENTRY_W'(e)) begin
          issued_q[e] <= 1'b1;
          light_q[e]  <= mem_light_i;
        end
        if (lw_gnt_i && entry_of(
                lw_id_i
            ) == ENTRY_W'(e) && owner_q[e] == lw_id_i && instr_q[e].chain_wr &&
                lw_offset > wr_cnt_q[e]) begin
          wr_cnt_q[e] <= lw_offset;
        end
        if (done_here) done_q[e] <= 1'b1;
        if (chk_i) chk_wait_q[e] <= 1'b0;

        if (entry_retire[e] || hand_off[e]) held_q[e] <= 1'b0;
      end
    end

    // Relayouts may still be queued for an entry that is otherwise complete.
    // A completion in the cycle of the hand-off is kept by staying.
    assign entry_retire[e] = held_q[e] && done_q[e] && !chk_wait_q[e] && (rl_q[e] == '0) && !post_q[e];
    assign sent_light[e] = held_q[e] && light_q[e] && issued_q[e];
    assign hand_off[e] = sent_light[e] && !done_q[e] && !done_here && (rl_q[e] == '0) && !post_q[e];
  end

  // An id is in flight from allocation until its entry retires, or for a
  // handed-off load until the unit reports it done
  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      retire[i] = owns[i] ? entry_retire[entry_of(VID_W'(i))] :
          valid_q[i] && mem_done_i && (mem_done_id_i == VID_W'(i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < SB_DEPTH; i++) begin
        if (alloc_i && alloc_id_i == VID_W'(i)) valid_q[i] <= 1'b1;
        else if (retire[i]) valid_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < SB_ENTRIES; e++) begin
      if (alloc_i && entry_of(alloc_id_i) == ENTRY_W'(e)) instr_q[e] <= alloc_entry_i;
    end
  end

  // Age matrix: older_q[k][e] is set when k was held as e was allocated
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < SB_ENTRIES; e++) older_q[e] <= '0;
    end else if (alloc_i) begin
      for (int unsigned k = 0; k < SB_ENTRIES; k++) begin
        older_q[k][entry_of(
            alloc_id_i
        )] <= held_q[k] && !entry_retire[k] && !hand_off[k] && (ENTRY_W'(k) != entry_of(
            alloc_id_i
        ));
        if (ENTRY_W'(k) == entry_of(alloc_id_i)) older_q[k] <= '0;
      end
    end
  end

  // ==========================================================================
  // Pending reads and writes of every entry
  // ==========================================================================
  // Each entry keeps the registers it has still to read and to write, set at
  // allocation and cleared as it progresses. One group mask per kind of event
  // is shared by all entries.
  logic [N_VREGS-1:0] left_w_q[SB_ENTRIES];
  logic [N_VREGS-1:0] left_r_q[SB_ENTRIES];
  logic [N_VREGS-1:0] pend_w  [SB_ENTRIES];
  logic [N_VREGS-1:0] pend_r  [SB_ENTRIES];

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

  assign wb_dst   = instr_q[entry_of(wb_id_i)].dst;
  assign wb_shift = instr_q[entry_of(wb_id_i)].shd;
  assign wb_done  = span_done(wb_dst, wr_cnt_q[entry_of(wb_id_i)] + 1'b1, wb_shift);

  // Lane issue of one element group. The lanes may sample v0 late in the
  // pipeline, so a younger write of v0 waits for the last write-back.
  entry_t               issue_entry;
  logic   [  CNT_W-1:0] issue_count;
  logic   [N_VREGS-1:0] issue_done;

  assign issue_entry = entry_of(arith_id_i);
  assign issue_count = rd_cnt_q[issue_entry] + 1'b1;

  always_comb begin
    issue_done = span_done(instr_q[issue_entry].src1, issue_count, instr_q[issue_entry].sh1) |
        span_done(instr_q[issue_entry].src2, issue_count, instr_q[issue_entry].sh2) |
        span_done(instr_q[issue_entry].srcd, issue_count, instr_q[issue_entry].shd);
    issue_done[0] = issue_done[0] && !instr_q[issue_entry].v0_rd;
  end

  // Load write grant on register offset k: the registers below k are complete
  logic [ VREG_W-1:0] lw_base;
  logic [N_VREGS-1:0] lw_done;

  assign lw_base = instr_q[entry_of(lw_id_i)].dst.base;
  assign lw_done = group_mask(lw_base, CNT_W'(lw_reg_i - lw_base));

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < SB_ENTRIES; e++) begin
      if (alloc_i && entry_of(alloc_id_i) == ENTRY_W'(e)) begin
        left_w_q[e] <= alloc_w;
        left_r_q[e] <= alloc_r;
      end else begin
        if (wb_valid_i && entry_of(wb_id_i) == ENTRY_W'(e)) left_w_q[e] <= left_w_q[e] & ~wb_done;
        if (lw_gnt_i && entry_of(
                lw_id_i
            ) == ENTRY_W'(e) && owner_q[e] == lw_id_i && instr_q[e].chain_wr) begin
          left_w_q[e] <= left_w_q[e] & ~lw_done;
        end
        if (arith_fire_i && issue_entry == ENTRY_W'(e)) left_r_q[e] <= left_r_q[e] & ~issue_done;
        if (mem_fire_i && entry_of(mem_id_i) == ENTRY_W'(e)) begin
          left_r_q[e][0] <= 1'b0;
          if (mem_light_i) left_w_q[e] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Pending writes of sent unit-stride loads
  // ==========================================================================
  // A light load is sent only when no older instruction reads or writes its
  // destination, so at most one sent load owes each register, and every
  // instruction that meets a set bit is younger than the load that set it.
  // The bits are taken over from left_w_q in the cycle the command is sent.
  logic [N_VREGS-1:0] load_w_q;
  logic [N_VREGS-1:0] load_set;

  always_comb begin
    load_set = '0;
    if (mem_fire_i && mem_light_i) begin
      load_set = span_mask(instr_q[entry_of(mem_id_i)].dst);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) load_w_q <= '0;
    else load_w_q <= (load_w_q & ~wr_rel_i) | load_set;
  end

  always_comb begin
    for (int unsigned e = 0; e < SB_ENTRIES; e++) begin
      pend_w[e] = '0;
      pend_r[e] = '0;
      if (held_q[e]) begin
        pend_w[e] = (done_q[e] ? '0 : left_w_q[e]) | rl_q[e] | N_VREGS'(post_q[e]);
        pend_r[e] = done_q[e] ? '0 : left_r_q[e];
      end
    end
  end

  // Every entry is older than the instruction still in the dispatch stage
  always_comb begin
    busy_all_w_o = load_w_q;
    busy_all_r_o = '0;
    for (int unsigned k = 0; k < SB_ENTRIES; k++) begin
      busy_all_w_o = busy_all_w_o | pend_w[k];
      busy_all_r_o = busy_all_r_o | pend_r[k];
    end
  end

  // A sent light load needs no grant, since nothing older touches its
  // destination
  logic [N_VREGS-1:0] entry_busy_w[SB_ENTRIES];
  logic [N_VREGS-1:0] entry_busy_r[SB_ENTRIES];

  always_comb begin
    for (int unsigned e = 0; e < SB_ENTRIES; e++) begin
      entry_busy_w[e] = load_w_q;
      entry_busy_r[e] = '0;
      for (int unsigned k = 0; k < SB_ENTRIES; k++) begin
        if (older_q[k][e]) begin
          entry_busy_w[e] = entry_busy_w[e] | pend_w[k];
          entry_busy_r[e] = entry_busy_r[e] | pend_r[k];
        end
      end
      if (sent_light[e]) begin
        entry_busy_w[e] = '0;
        entry_busy_r[e] = '0;
      end
    end
  end

  assign busy_w_o        = entry_busy_w;
  assign busy_r_o        = entry_busy_r;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Each id's view of the entry its low bits name. The entry arrays go out
  // once, so that every select of them is eight wide.
  assign entry_o         = instr_q;
  assign entry_issued_o  = rd_cnt_q;
  assign entry_written_o = wr_cnt_q;
  assign entry_rl_o      = rl_q;
  assign entry_post_o    = post_q;

  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      entry_sent_o[i]  = !owns[i] || issued_q[entry_of(VID_W'(i))];
      entry_taken_o[i] = held_q[entry_of(VID_W'(i))];
    end
  end

  // A handed-off load keeps its id but no entry
  assign entry_valid_o = valid_q;
  assign entry_light_o = valid_q & ~owns;

endmodule
