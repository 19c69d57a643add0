// ============================================================================
// jv_vseq_mem.sv : Load-store and cross-lane command issue
// ============================================================================

module jv_vseq_mem
  import jv_vec_pkg::*;
  import jv_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Scoreboard and the oldest unissued operands of each group
    input varith_t                  arith_op_i,
    input vmemop_t                  mem_op_i,
    input logic    [  SB_DEPTH-1:0] entry_valid_i,
    input logic    [  SB_DEPTH-1:0] entry_sent_i,
    input logic    [SB_ENTRIES-1:0] entry_post_i,
    input logic    [  SB_DEPTH-1:0] entry_light_i,
    input logic    [   N_VREGS-1:0] entry_rl_i       [SB_ENTRIES],
    input logic    [   N_VREGS-1:0] busy_w_i         [SB_ENTRIES],
    input logic    [   N_VREGS-1:0] busy_r_i         [SB_ENTRIES],
    input logic    [   N_VREGS-1:0] busy_all_w_i,
    input logic    [   N_VREGS-1:0] busy_all_r_i,
    input logic                     arith_sel_valid_i,
    input logic    [     VID_W-1:0] arith_sel_i,
    input logic                     mem_sel_valid_i,
    input logic    [     VID_W-1:0] mem_sel_i,

    // Relayout queue
    input  logic      rl_valid_i,
    input  relayout_t rl_head_i,
    output logic      rl_pop_o,

    // Cross-lane unit
    jv_vxl_if.seq vxl,

    // Load-store unit
    jv_vmem_if.seq vmem,

    // Scoreboard events
    output logic              xl_fire_o,
    output logic [ VID_W-1:0] xl_id_o,
    output logic              xl_done_o,
    output logic [ VID_W-1:0] xl_done_id_o,
    output logic              rl_done_o,
    output logic [ VID_W-1:0] rl_done_id_o,
    output logic [VREG_W-1:0] rl_done_reg_o,
    output logic              mem_fire_o,
    output logic [ VID_W-1:0] mem_id_o,
    output logic              mem_light_o,
    output logic              lw_gnt_o,
    output logic [ VID_W-1:0] lw_id_o,
    output logic [VREG_W-1:0] lw_reg_o,
    output logic              xl_idle_o
);

  // An id in flight names the entry of its low bits. Indexing by entry keeps
  // the id inputs off the wide busy masks.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ENTRY_W-1:0] entry_id(logic [VID_W-1:0] id);
    return id[ENTRY_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Cross-lane command in flight
  // ==========================================================================
  logic              inflight_q;
  logic              inflight_rl_q;
  logic [VREG_W-1:0] inflight_reg_q;
  logic              cmd_fire;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_q     <= 1'b0;
      inflight_rl_q  <= 1'b0;
      inflight_reg_q <= '0;
    end else if (cmd_fire) begin
      inflight_q     <= 1'b1;
      inflight_rl_q  <= rl_pop_o;
      inflight_reg_q <= rl_head_i.vreg;
    end else if (vxl.done_valid) begin
      inflight_q <= 1'b0;
    end
  end

  assign xl_idle_o     = !inflight_q;
  assign xl_done_o     = vxl.done_valid && !inflight_rl_q;
  assign xl_done_id_o  = vxl.done_id;
  assign rl_done_o     = vxl.done_valid && inflight_rl_q;
  assign rl_done_id_o  = vxl.done_id;
  assign rl_done_reg_o = inflight_reg_q;

  // ==========================================================================
  // Relayout and cross-lane instruction selection
  // ==========================================================================
  // A relayout rewrites its register in place, so it waits like a writer.
  // It goes ahead of a cross-lane instruction because the queue holds
  // relayouts in program order and younger instructions may wait on them.
  // Relayouts of the instruction still in the dispatch stage run before it
  // is allocated, against every entry in flight, so that a group larger
  // than the relayout queue cannot stall its own allocation.
  logic                  rl_ok;
  logic                  rl_free;
  logic                  xi_ok;
  varith_t               xi;
  logic    [N_VREGS-1:0] xi_src;
  logic    [N_VREGS-1:0] xi_dst;

  assign rl_free = entry_valid_i[rl_head_i.id] ? !busy_w_i[entry_id(
      rl_head_i.id
  )][rl_head_i.vreg] && !busy_r_i[entry_id(
      rl_head_i.id
  )][rl_head_i.vreg] : !busy_all_w_i[rl_head_i.vreg] && !busy_all_r_i[rl_head_i.vreg];
  assign rl_ok = rl_valid_i && rl_free &&
                 (!rl_head_i.post || (entry_valid_i[rl_head_i.id] && entry_sent_i[rl_head_i.id]));

  assign xi = arith_op_i;
  assign xi_src = (xi.src1.used ? group_mask(
      xi.src1.base, xi.src1.regs
  ) : '0) | (xi.src2.used ? group_mask(
      xi.src2.base, xi.src2.regs
  ) : '0) | N_VREGS'(xi.v0_rd);
  assign xi_dst = xi.dst.used ? group_mask(xi.dst.base, xi.dst.regs) : '0;

  assign xi_ok = arith_sel_valid_i && (xi.cls == CL_XL) && (entry_rl_i[entry_id(
      arith_sel_i
  )] == '0) && (((xi_src | xi_dst) & busy_w_i[entry_id(
      arith_sel_i
  )]) == '0) && ((xi_dst & busy_r_i[entry_id(
      arith_sel_i
  )]) == '0);

  always_comb begin
    vxl.cmd       = '0;
    vxl.cmd_valid = 1'b0;
    rl_pop_o      = 1'b0;
    if (!inflight_q && rl_ok) begin
      vxl.cmd_valid  = 1'b1;
      vxl.cmd.id     = rl_head_i.id;
      vxl.cmd.op     = XOP_RELAYOUT;
      vxl.cmd.sew    = rl_head_i.to_w;
      vxl.cmd.from_w = rl_head_i.from_w;
      vxl.cmd.regs   = CNT_W'(1);
      vxl.cmd.vd     = rl_head_i.vreg;
      vxl.cmd.vs2    = rl_head_i.vreg;
      vxl.cmd.vm     = 1'b1;
      vxl.cmd.save   = rl_head_i.save;
      vxl.cmd.save_w = rl_head_i.save_w;
      rl_pop_o       = vxl.cmd_ready;
    end else if (!inflight_q && xi_ok) begin
      vxl.cmd_valid  = 1'b1;
      vxl.cmd.id     = arith_sel_i;
      vxl.cmd.op     = xi.xop;
      vxl.cmd.sew    = xi.sew;
      vxl.cmd.from_w = xi.from_w;
      vxl.cmd.regs   = xi.xregs;
      vxl.cmd.vd     = xi.dst.base;
      vxl.cmd.vs1    = xi.src1.base;
      vxl.cmd.vs2    = xi.src2.base;
      vxl.cmd.vm     = xi.vm;
      vxl.cmd.vl     = xi.vl;
      vxl.cmd.vstart = xi.vstart;
      vxl.cmd.vlmax  = xi.vlmax;
      vxl.cmd.scalar = xi.scalar;
    end
  end

  assign cmd_fire  = vxl.cmd_valid && vxl.cmd_ready;
  assign xl_fire_o = cmd_fire && !rl_pop_o;
  assign xl_id_o   = arith_sel_i;

  // ==========================================================================
  // Memory commands, program order
  // ==========================================================================
  vmemop_t mi;

  assign mi = mem_op_i;

  always_comb begin
    vmem.cmd           = '0;
    vmem.cmd.id        = mem_sel_i;
    vmem.cmd.store     = mi.store;
    vmem.cmd.mode      = mi.mode;
    vmem.cmd.ff        = mi.ff;
    vmem.cmd.nf        = mi.nf;
    vmem.cmd.eew       = mi.eew;
    vmem.cmd.sew       = mi.sew;
    vmem.cmd.data_regs = mi.data_regs;
    vmem.cmd.idx_regs  = mi.idx_regs;
    vmem.cmd.vd        = mi.vd;
    vmem.cmd.vs2       = mi.vs2;
    vmem.cmd.vm        = mi.vm;
    vmem.cmd.vl        = mi.vl;
    vmem.cmd.vstart    = mi.vstart;
    vmem.cmd.base      = mi.base;
    vmem.cmd.stride    = mi.stride;
    vmem.cmd.range_ok  = mi.range_ok;
  end

  // A remote unit-stride load that passed the range check leaves the
  // scoreboard once sent, so it waits until nothing older reads or writes its
  // destination. A load from the TCM needs no remote request and keeps its
  // entry, so that it can be sent early and chain on its register grants.
  logic               light;
  logic               remote;
  logic [N_VREGS-1:0] light_dst;
  logic               light_ok;

  assign remote = !((mi.base[63:32] == '0) && (mi.base[31:16] == jv_pkg::TCM_BASE[31:16]));
  assign light = !mi.store && mi.range_ok && remote &&
                 ((mi.mode inside {VM_WHOLE, VM_MASK}) || (mi.mode == VM_UNIT && mi.nf == '0));
  assign light_dst = group_mask(mi.vd, mi.data_regs);
  assign light_ok = !light || ((light_dst & (busy_w_i[entry_id(
      mem_sel_i
  )] | busy_r_i[entry_id(
      mem_sel_i
  )])) == '0);

  // The unit latches v0 with the command, so a masked access waits for v0
  assign vmem.cmd_valid = mem_sel_valid_i && (entry_rl_i[entry_id(
      mem_sel_i
  )] == '0) && !(mi.v0_rd && busy_w_i[entry_id(
      mem_sel_i
  )][0]) && light_ok;
  assign mem_fire_o = vmem.cmd_valid && vmem.cmd_ready;
  assign mem_light_o = light;
  assign mem_id_o = mem_sel_i;

  // ==========================================================================
  // Register grants
  // ==========================================================================
  // The unit names each load write and index read one cycle ahead, and every
  // grant leaves a flip-flop in the cycle after its name. A register free of
  // older accesses stays free, so a grant decided a cycle early still holds.
  // The unit asks only for ids in flight, and a handed-off load needs no
  // grant. Each entry's bit is selected by the register first and the entry
  // last. The index view adds v0 while a post relayout of the entry is
  // pending.
  logic [   N_VREGS-1:0] lw_view    [SB_ENTRIES];
  logic [   N_VREGS-1:0] ix_view    [SB_ENTRIES];
  logic [SB_ENTRIES-1:0] lw_bits;
  logic [SB_ENTRIES-1:0] ix_bits;
  logic [   ENTRY_W-1:0] lw_entry;
  logic [   ENTRY_W-1:0] ix_entry;
  logic                  lw_named_q;
  logic                  lw_gnt_q;
  logic                  lw_light_q;
  logic [     VID_W-1:0] lw_id_q;
  logic [    VREG_W-1:0] lw_reg_q;
  logic                  ix_gnt_q;

  // A refused load write stays named. It is asked for again from the copy
  // here, so that the unit's name never waits on the grant and no path
  // crosses the boundary twice. The unit holds the write meanwhile.
  logic                  lw_wait;
  logic                  lw_name;
  logic                  lw_light;
  logic [     VID_W-1:0] lw_id;
  logic [    VREG_W-1:0] lw_reg;

  assign lw_wait  = lw_named_q && !lw_gnt_q;
  assign lw_name  = lw_wait || vmem.lw_req;
  assign lw_light = lw_wait ? lw_light_q : vmem.lw_light;
  assign lw_id    = lw_wait ? lw_id_q : vmem.lw_id;
  assign lw_reg   = lw_wait ? lw_reg_q : vmem.lw_reg;

  always_comb begin
    for (int unsigned e = 0; e < SB_ENTRIES; e++) begin
      lw_view[e] = busy_w_i[e] | busy_r_i[e];
      ix_view[e] = busy_w_i[e] | N_VREGS'(entry_post_i[e]);
      lw_bits[e] = lw_view[e][lw_reg];
      ix_bits[e] = ix_view[e][vmem.ix_reg];
    end
  end

  assign lw_entry = entry_id(lw_id);
  assign ix_entry = entry_id(vmem.ix_id);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lw_named_q <= 1'b0;
      lw_gnt_q   <= 1'b0;
      ix_gnt_q   <= 1'b0;
    end else begin
      lw_named_q <= lw_name;
      lw_gnt_q   <= lw_name && (lw_light || !lw_bits[lw_entry]);
      ix_gnt_q   <= vmem.ix_req && !ix_bits[ix_entry];
    end
  end

  always_ff @(posedge clk_i) begin
    lw_light_q <= lw_light;
    lw_id_q    <= lw_id;
    lw_reg_q   <= lw_reg;
  end

  assign vmem.lw_gnt = lw_gnt_q;
  assign vmem.ix_gnt = ix_gnt_q;
  assign lw_gnt_o    = lw_gnt_q;
  assign lw_id_o     = lw_id_q;
  assign lw_reg_o    = lw_reg_q;

  // Store data reads are named and granted like load writes. A refused read
  // is asked for again from the copy here for as long as the unit holds
  // sr_req, and the unit withdraws it by dropping sr_req for a cycle.
  logic              sr_named_q;
  logic              sr_gnt_q;
  logic [ VID_W-1:0] sr_id_q;
  logic [VREG_W-1:0] sr_reg_q;
  logic              sr_wait;
  logic [ VID_W-1:0] sr_id;
  logic [VREG_W-1:0] sr_reg;
  logic              sr_free;

  assign sr_wait = sr_named_q && !sr_gnt_q && vmem.sr_req;
  assign sr_id   = sr_wait ? sr_id_q : vmem.sr_id;
  assign sr_reg  = sr_wait ? sr_reg_q : vmem.sr_reg;
  assign sr_free = entry_light_i[sr_id] ||
                   (!busy_w_i[entry_id(sr_id)][sr_reg] &&
                    !(entry_post_i[entry_id(sr_id)] && sr_reg == '0));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sr_named_q <= 1'b0;
      sr_gnt_q   <= 1'b0;
    end else begin
      sr_named_q <= vmem.sr_req;
      sr_gnt_q   <= vmem.sr_req && sr_free;
    end
  end

  always_ff @(posedge clk_i) begin
    sr_id_q  <= sr_id;
    sr_reg_q <= sr_reg;
  end

  assign vmem.sr_gnt = sr_gnt_q;

endmodule
