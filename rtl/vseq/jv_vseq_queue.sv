// ============================================================================
// jv_vseq_queue.sv : Dispatch stage, layout tags and relayout queue
// ============================================================================

module jv_vseq_queue
  import jv_vec_pkg::*;
  import jv_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core dispatch
    input  logic        disp_valid_i,
    output logic        disp_ready_o,
    input  logic [31:0] disp_instr_i,
    input  logic [ 4:0] disp_vtype_i,
    input  logic [63:0] disp_vl_i,
    input  logic [63:0] disp_vstart_i,
    input  logic [ 1:0] disp_vxrm_i,
    input  logic [63:0] disp_rs1_i,
    input  logic [63:0] disp_rs2_i,
    input  logic        disp_range_ok_i,

    // Scoreboard allocation, ids in dispatch order
    input  logic    [SB_DEPTH-1:0] entry_busy_i,
    input  logic    [SB_DEPTH-1:0] entry_taken_i,
    input  logic                   alloc_room_i,
    output logic                   alloc_o,
    output logic    [   VID_W-1:0] alloc_id_o,
    output vinstr_t                alloc_instr_o,
    output logic    [ N_VREGS-1:0] alloc_relayout_o,
    output logic                   alloc_check_o,
    output logic                   alloc_post_o,

    // Relayouts waiting for the cross-lane unit
    output logic                   rl_valid_o,
    output relayout_t              rl_head_o,
    input  logic                   rl_pop_i,
    input  logic                   rl_done_i,
    input  logic      [ VID_W-1:0] rl_done_id_i,
    input  logic      [VREG_W-1:0] rl_done_reg_i,

    output logic stage_load_o,
    output logic stage_store_o,
    output logic empty_o
);

  // ==========================================================================
  // Dispatch buffer
  // ==========================================================================
  // Two entries, the head decoded in place. disp_ready_o is a flop set while
  // an entry will be free next cycle, which keeps the decoder and the tag
  // checks off the path back to the core.
  localparam int unsigned BUF_DEPTH = 2;

  typedef struct packed {
    logic [31:0]     instr;
    logic [4:0]      vtype;
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] vstart;
    logic [1:0]      vxrm;
    logic [63:0]     rs1;
    logic [63:0]     rs2;
    logic            range_ok;
  } dispatch_t;

  dispatch_t               slot_q      [BUF_DEPTH];
  dispatch_t               incoming;
  logic      [        1:0] count_q;
  logic      [        1:0] count_next;
  logic                    ready_q;
  logic                    stage_valid;

  logic                    accept;
  logic                    advance;
  logic      [N_VREGS-1:0] rl_finished;
  logic      [  VID_W-1:0] alloc_id_q;
  logic      [N_VREGS-1:0] stage_rl_q;

  // vl and vstart never exceed VLMAX, which is at most 256
  assign incoming.instr    = disp_instr_i;
  assign incoming.vtype    = disp_vtype_i;
  assign incoming.vl       = (disp_vl_i > 64'(VLEN)) ? VL_W'(VLEN) : disp_vl_i[VL_W-1:0];
  assign incoming.vstart   = (disp_vstart_i > 64'(VLEN)) ? VL_W'(VLEN) : disp_vstart_i[VL_W-1:0];
  assign incoming.vxrm     = disp_vxrm_i;
  assign incoming.rs1      = disp_rs1_i;
  assign incoming.rs2      = disp_rs2_i;
  assign incoming.range_ok = disp_range_ok_i;

  // Ids are counted from the core's acceptances and handed back in program
  // order. An instruction is taken only when the id it will get has been
  // handed back, so no id is reused while an older instruction is in flight.
  logic [VID_W-1:0] head_id_q;
  logic [  VID_W:0] held_q;
  logic             release_id;
  logic [  VID_W:0] held_after;
  logic [  VID_W:0] held_next;

  assign release_id   = (held_q != '0) && !entry_busy_i[head_id_q];
  assign held_after   = held_q - (VID_W + 1)'(release_id);
  assign held_next    = held_after + (VID_W + 1)'(advance);
  assign disp_ready_o = ready_q;
  assign accept       = disp_valid_i && ready_q;
  assign stage_valid  = (count_q != '0);
  assign count_next   = count_q + 2'(accept) - 2'(advance);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_id_q <= '0;
      held_q    <= '0;
      count_q   <= '0;
      ready_q   <= 1'b0;
    end else begin
      if (release_id) head_id_q <= head_id_q + 1'b1;
      held_q <= held_next;
      count_q <= count_next;
      ready_q <= (count_next < 2'(BUF_DEPTH)) &&
                 ((held_next + (VID_W + 1)'(count_next)) < (VID_W + 1)'(SB_DEPTH));
    end
  end

  // The flop ready lets nothing in while both entries are full
  always_ff @(posedge clk_i) begin
    if (advance && count_q == 2'd2) begin
      slot_q[0] <= slot_q[1];
    end else if (accept && (count_q == 2'd0 || (count_q == 2'd1 && advance))) begin
      slot_q[0] <= incoming;
    end
    if (accept && count_q == 2'd1 && !advance) begin
      slot_q[1] <= incoming;
    end
  end

  // ==========================================================================
  // Decode
  // ==========================================================================
  vinstr_t decoded;

  jv_vseq_decode u_decode (
      .instr_i   (slot_q[0].instr),
      .vtype_i   (slot_q[0].vtype),
      .vl_i      (slot_q[0].vl),
      .vstart_i  (slot_q[0].vstart),
      .vxrm_i    (slot_q[0].vxrm),
      .rs1_i     (slot_q[0].rs1),
      .rs2_i     (slot_q[0].rs2),
      .range_ok_i(slot_q[0].range_ok),
      .instr_o   (decoded)
  );

  // ==========================================================================
  // Layout tags
  // ==========================================================================
  ew_e     tag_q    [N_VREGS];

  // Whole-register moves and stores take the layout of their first source
  // register. A mask-layout store source is first brought to bytes, and so is
  // the source of a store resumed at a nonzero vstart, which counts bytes.
  ew_e     copy_lay;
  vinstr_t shaped;

  always_comb begin
    copy_lay = tag_q[decoded.src2.base];
    shaped   = decoded;
    if (decoded.dst_copy) begin
      shaped.src2.lay = copy_lay;
      shaped.dst.lay  = copy_lay;
      shaped.sew      = copy_lay;
    end
    if (decoded.cls == CL_STORE && decoded.mode == VM_WHOLE) begin
      shaped.srcd.lay = (tag_q[decoded.srcd.base] == EW_1 || slot_q[0].vstart != '0) ?
          EW_8 : tag_q[decoded.srcd.base];
      shaped.eew      = shaped.srcd.lay;
    end
  end

  // Registers read at another layout, or written in part at another layout,
  // and destination registers still to be saved
  logic [N_VREGS-1:0] saved_q;
  logic [N_VREGS-1:0] need;
  ew_e                want        [N_VREGS];
  ew_e                v0_data_lay;

  function automatic logic in_group(logic used, logic [VREG_W-1:0] base, logic [CNT_W-1:0] regs,
                                    logic [VREG_W-1:0] r);
    logic [VREG_W-1:0] offset;
    offset = r - base;
    return used && ({1'b0, offset} < (VREG_W + 1)'(regs));
  endfunction

  always_comb begin
    v0_data_lay = tag_q[0];
    for (int unsigned r = 0; r < N_VREGS; r++) begin
      want[r] = tag_q[r];
      if (in_group(
              shaped.dst.used, shaped.dst.base, shaped.dst.regs, VREG_W'(r)
          ) && shaped.dst_partial)
        want[r] = shaped.dst.lay;
      if (in_group(shaped.srcd.used, shaped.srcd.base, shaped.srcd.regs, VREG_W'(r)))
        want[r] = shaped.srcd.lay;
      if (in_group(shaped.src1.used, shaped.src1.base, shaped.src1.regs, VREG_W'(r)))
        want[r] = shaped.src1.lay;
      if (in_group(shaped.src2.used, shaped.src2.base, shaped.src2.regs, VREG_W'(r)))
        want[r] = shaped.src2.lay;
      if (r == 0) v0_data_lay = want[r];
      if (r == 0 && shaped.v0_rd) want[r] = EW_1;
      need[r] = stage_valid && !shaped.noop &&
                ((want[r] != tag_q[r]) || (shaped.merge[r] && !saved_q[r]));
    end
  end

  // A masked load or store whose index or data group holds v0 reads v0 in two
  // layouts. The load-store unit takes the mask with the command, so v0 goes
  // to the mask layout first and back to the data layout after the command.
  logic v0_split;

  assign v0_split = stage_valid && !shaped.noop && shaped.v0_rd &&
                    (shaped.cls inside {CL_LOAD, CL_STORE}) &&
                    (in_group(
      shaped.srcd.used, shaped.srcd.base, shaped.srcd.regs, '0
  ) || in_group(
      shaped.src2.used, shaped.src2.base, shaped.src2.regs, '0
  )) && (v0_data_lay != EW_1);

  // ==========================================================================
  // Relayout pushes, one register per cycle
  // ==========================================================================
  logic                   entry_free;
  logic                   rl_push;
  logic                   rl_full;
  logic      [VREG_W-1:0] rl_reg;
  relayout_t              rl_new;

  assign entry_free = !entry_busy_i[alloc_id_q] && !entry_taken_i[alloc_id_q];

  always_comb begin
    rl_reg = '0;
    for (int r = N_VREGS - 1; r >= 0; r--) begin
      if (need[r]) rl_reg = VREG_W'(r);
    end
  end

  // The lanes have one set of save slots. A save waits until the last
  // instruction that used them has retired.
  logic             merge_live_q;
  logic [VID_W-1:0] merge_id_q;
  logic             save_wait;

  assign save_wait = shaped.merge[rl_reg] && merge_live_q && entry_busy_i[merge_id_q];

  logic      post_push;
  relayout_t rl_post;

  assign rl_push        = stage_valid && entry_free && (need != '0) && !rl_full && !save_wait;
  assign rl_new.post    = 1'b0;
  assign rl_new.id      = alloc_id_q;
  assign rl_new.vreg    = rl_reg;
  assign rl_new.from_w  = tag_q[rl_reg];
  assign rl_new.to_w    = want[rl_reg];
  assign rl_new.save    = shaped.merge[rl_reg];
  assign rl_new.save_w  = shaped.dst.lay;

  assign post_push      = advance && v0_split;
  assign rl_post.post   = 1'b1;
  assign rl_post.id     = alloc_id_q;
  assign rl_post.vreg   = '0;
  assign rl_post.from_w = EW_1;
  assign rl_post.to_w   = v0_data_lay;
  assign rl_post.save   = 1'b0;
  assign rl_post.save_w = EW_8;

  logic rl_ready;

  // The fill level is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  jv_fifo #(
      .WIDTH($bits(relayout_t)),
      .DEPTH(RL_DEPTH)
  ) u_rl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rl_push || post_push),
      .push_ready_o(rl_ready),
      .push_data_i (post_push ? rl_post : rl_new),
      .pop_valid_o (rl_valid_o),
      .pop_ready_i (rl_pop_i),
      .pop_data_o  (rl_head_o),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rl_full = !rl_ready;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // An instruction without elements still passes through the lanes as one
  // micro-op with vl 0, so that its completion is seen like any other. It
  // names v0 as destination to keep external writes to v0 out of its
  // write-back cycle.
  vinstr_t empty;

  always_comb begin
    empty          = '0;
    empty.cls      = CL_ARITH;
    empty.noop     = 1'b1;
    empty.known    = shaped.known;
    empty.dst.used = 1'b1;
    empty.dst.regs = CNT_W'(1);
    empty.dst.lay  = tag_q[0];
    empty.op       = LOP_ADD;
    empty.sew      = EW_8;
    empty.act_w    = EW_8;
    empty.vm       = 1'b1;
  end

  assign alloc_post_o = post_push;

  // Nothing is processed, but the core still waits for the check result
  assign alloc_check_o = advance && shaped.noop && (shaped.cls inside {CL_LOAD, CL_STORE}) &&
                         !shaped.range_ok;

  assign advance = stage_valid && entry_free && alloc_room_i && (need == '0) &&
                   !(v0_split && rl_full);
  assign alloc_o = advance;
  assign alloc_id_o = alloc_id_q;
  always_comb begin
    alloc_instr_o         = shaped.noop ? empty : shaped;
    alloc_instr_o.dst_old = tag_q[shaped.dst.base];
  end
  assign alloc_relayout_o = stage_rl_q & ~rl_finished;

  // A relayout can complete before its instruction is allocated
  always_comb begin
    rl_finished = '0;
    if (rl_done_i && rl_done_id_i == alloc_id_q) rl_finished[rl_done_reg_i] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_id_q <= '0;
      stage_rl_q <= '0;
      saved_q    <= '0;
    end else begin
      if (advance) begin
        alloc_id_q <= alloc_id_q + 1'b1;
        stage_rl_q <= '0;
        saved_q    <= '0;
      end else begin
        stage_rl_q <= (stage_rl_q & ~rl_finished) | (N_VREGS'(rl_push) << rl_reg);
        saved_q    <= saved_q | (N_VREGS'(rl_push && rl_new.save) << rl_reg);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      merge_live_q <= 1'b0;
      merge_id_q   <= '0;
    end else if (advance && !shaped.noop && shaped.merge != '0) begin
      merge_live_q <= 1'b1;
      merge_id_q   <= alloc_id_q;
    end else if (!entry_busy_i[merge_id_q]) begin
      merge_live_q <= 1'b0;
    end
  end

  // Tags follow program order: a relayout sets its register at the push, the
  // destination group is set when the instruction is allocated
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < N_VREGS; r++) tag_q[r] <= EW_8;
    end else begin
      if (rl_push) tag_q[rl_reg] <= want[rl_reg];
      if (advance && !shaped.noop && shaped.dst.used) begin
        for (int unsigned r = 0; r < N_VREGS; r++) begin
          if (in_group(shaped.dst.used, shaped.dst.base, shaped.dst.regs, VREG_W'(r)))
            tag_q[r] <= shaped.dst.lay;
        end
      end
      if (post_push) tag_q[0] <= v0_data_lay;
    end
  end

  // Only vector instructions are dispatched, so the opcode tells loads from
  // stores in both entries
  logic [BUF_DEPTH-1:0] slot_load;
  logic [BUF_DEPTH-1:0] slot_store;

  always_comb begin
    for (int unsigned k = 0; k < BUF_DEPTH; k++) begin
      slot_load[k]  = (2'(k) < count_q) && (slot_q[k].instr[6:0] == 7'b0000111);
      slot_store[k] = (2'(k) < count_q) && (slot_q[k].instr[6:0] == 7'b0100111);
    end
  end

  assign stage_load_o  = |slot_load;
  assign stage_store_o = |slot_store;
  assign empty_o       = !stage_valid && !rl_valid_o;

endmodule
