// ============================================================================
// jv_vseq_pkg.sv : Vector sequencer decoded instruction types
// ============================================================================

package jv_vseq_pkg;

  import jv_vec_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned RL_DEPTH = 8;
  localparam int unsigned CNT_W = 4;

  // Scoreboard entries. An id owns entry id mod SB_ENTRIES, and a sent
  // unit-stride load gives its entry up and keeps only its id.
  localparam int unsigned SB_ENTRIES = 8;
  localparam int unsigned ENTRY_W = $clog2(SB_ENTRIES);

  // One bit per vector register
  typedef logic [N_VREGS-1:0] vregs_t;

  // ==========================================================================
  // Decoded instruction
  // ==========================================================================
  typedef enum logic [1:0] {
    CL_ARITH = 2'd0,
    CL_XL    = 2'd1,
    CL_LOAD  = 2'd2,
    CL_STORE = 2'd3
  } vclass_e;

  // A register group as the instruction touches it. lay is the layout the
  // instruction reads or writes it at; regs counts registers (1 to 8).
  typedef struct packed {
    logic              used;
    logic [VREG_W-1:0] base;
    logic [CNT_W-1:0]  regs;
    ew_e               lay;
  } vgroup_t;

  // Groups: src1 is vs1, src2 is vs2 or the index group, srcd is the old
  // destination (accumulator, mask read-modify-write) or store data, dst is
  // the destination.
  typedef struct packed {
    vclass_e cls;
    logic    noop;
    logic    known;
    logic    xres;
    vgroup_t src1;
    vgroup_t src2;
    vgroup_t srcd;
    vgroup_t dst;
    logic    v0_rd;
    logic    dst_partial;
    logic    dst_copy;
    logic    dst_whole;
    ew_e     dst_old;
    logic    chain_wr;

    // Destination registers that are also sources at another layout
    vregs_t merge;

    // Lane micro-op template
    lop_e       op;
    ew_e        sew;
    ow_e        a_w;
    ow_e        d_w;
    ew_e        act_w;
    logic       b_scalar;
    logic       c_used;
    logic       mask_operand;
    logic       vm;
    logic       narrow;
    logic       mask_rmw;
    logic [1:0] lg_uops;
    logic [1:0] sh1;
    logic [1:0] sh2;
    logic [1:0] shd;
    logic [1:0] vxrm;

    // Cross-lane command
    xop_e             xop;
    logic [CNT_W-1:0] xregs;
    logic [VL_W-1:0]  vlmax;

    // Memory command
    logic             store;
    vmode_e           mode;
    logic             ff;
    logic [2:0]       nf;
    ew_e              eew;
    logic [CNT_W-1:0] data_regs;
    logic [CNT_W-1:0] idx_regs;
    logic             range_ok;

    // Operands
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] vstart;
    logic [63:0]     scalar;
    logic [63:0]     stride;
  } vinstr_t;

  // ==========================================================================
  // Scoreboard entry and issue operands
  // ==========================================================================
  typedef struct packed {
    logic              used;
    logic [VREG_W-1:0] base;
    logic [CNT_W-1:0]  regs;
  } vspan_t;

  // What the hazard masks need while the instruction is in flight
  typedef struct packed {
    vclass_e    cls;
    vspan_t     src1;
    vspan_t     src2;
    vspan_t     srcd;
    vspan_t     dst;
    logic       v0_rd;
    logic       chain_wr;
    logic [1:0] sh1;
    logic [1:0] sh2;
    logic [1:0] shd;
  } ventry_t;

  // Arithmetic and cross-lane operands, kept in program order until issue.
  // from_w is the layout the cross-lane unit reads its copy or old vd at.
  typedef struct packed {
    vclass_e          cls;
    vspan_t           src1;
    vspan_t           src2;
    vspan_t           dst;
    logic             v0_rd;
    lop_e             op;
    ew_e              sew;
    ow_e              a_w;
    ow_e              d_w;
    ew_e              act_w;
    logic             b_scalar;
    logic             c_used;
    logic             mask_operand;
    logic             vm;
    logic             narrow;
    logic             mask_rmw;
    logic [1:0]       lg_uops;
    logic [1:0]       sh1;
    logic [1:0]       sh2;
    logic [1:0]       shd;
    logic [1:0]       vxrm;
    vregs_t           merge;
    xop_e             xop;
    ew_e              from_w;
    logic [CNT_W-1:0] xregs;
    logic [VL_W-1:0]  vlmax;
    logic [VL_W-1:0]  vl;
    logic [VL_W-1:0]  vstart;
    logic [63:0]      scalar;
  } varith_t;

  // Memory command fields, kept in program order until the command is sent
  typedef struct packed {
    logic              store;
    vmode_e            mode;
    logic              ff;
    logic [2:0]        nf;
    ew_e               eew;
    ew_e               sew;
    logic [CNT_W-1:0]  data_regs;
    logic [CNT_W-1:0]  idx_regs;
    logic [VREG_W-1:0] vd;
    logic [VREG_W-1:0] vs2;
    logic              vm;
    logic              v0_rd;
    logic [VL_W-1:0]   vl;
    logic [VL_W-1:0]   vstart;
    logic [63:0]       base;
    logic [63:0]       stride;
    logic              range_ok;
  } vmemop_t;

  // Relayout of one register on behalf of instruction id. A post relayout
  // runs once the instruction's command has been sent. A save relayout also
  // copies the register at layout save_w to the lanes' save slot.
  typedef struct packed {
    logic              post;
    logic [VID_W-1:0]  id;
    logic [VREG_W-1:0] vreg;
    ew_e               from_w;
    ew_e               to_w;
    logic              save;
    ew_e               save_w;
  } relayout_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Registers base .. base + regs - 1, wrapping at 32
  function automatic logic [N_VREGS-1:0] group_mask(logic [VREG_W-1:0] base,
                                                    logic [CNT_W-1:0] regs);
    logic [2*N_VREGS-1:0] wide;
    logic [  N_VREGS-1:0] run;
    run  = N_VREGS'((33'd1 << regs) - 33'd1);
    wide = {{N_VREGS{1'b0}}, run} << base;
    return wide[N_VREGS-1:0] | wide[2*N_VREGS-1:N_VREGS];
  endfunction

  // The layout is left behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vspan_t span_of(vgroup_t group);
    vspan_t span;
    span.used = group.used;
    span.base = group.base;
    span.regs = group.regs;
    return span;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CNT_W-1:0] min_regs(logic [CNT_W-1:0] a, logic [CNT_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

endpackage
