// ============================================================================
// jv_vseq_arith.sv : Lane micro-op issue, one element group per cycle
// ============================================================================

module jv_vseq_arith
  import jv_vec_pkg::*;
  import jv_vseq_pkg::*;
(
    // Oldest unissued instruction of the arithmetic group
    input logic                  sel_valid_i,
    input logic    [  VID_W-1:0] sel_i,
    // The cross-lane fields are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input varith_t               op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [  CNT_W-1:0] issued_i,
    input logic    [  CNT_W-1:0] written_i,
    input logic    [N_VREGS-1:0] relayout_i,
    input logic    [N_VREGS-1:0] busy_w_i,
    input logic    [N_VREGS-1:0] busy_r_i,

    // Lanes
    output logic      uop_valid_o,
    output lane_uop_t uop_o,
    input  logic      uop_ready_i,

    output logic             fire_o,
    output logic [VID_W-1:0] fire_id_o,
    output logic             fire_last_o
);

  // ==========================================================================
  // Element group j of the selected instruction
  // ==========================================================================
  logic [ CNT_W-1:0] j;
  logic [ CNT_W-1:0] uops;
  logic [VREG_W-1:0] a_reg;
  logic [VREG_W-1:0] b_reg;
  logic [VREG_W-1:0] d_reg;
  logic [       2:0] a_part;
  logic [       2:0] b_part;
  logic [  VL_W-1:0] elem0;
  logic              last;

  function automatic logic [2:0] part_of(logic [CNT_W-1:0] index, logic [1:0] shift);
    return 3'(index & ((CNT_W'(1) << shift) - 1'b1));
  endfunction

  assign j      = issued_i;
  assign uops   = CNT_W'(1) << op_i.lg_uops;
  assign last   = (j == uops - 1'b1);
  assign a_reg  = op_i.src2.base + VREG_W'(j >> op_i.sh2);
  assign b_reg  = op_i.src1.base + VREG_W'(j >> op_i.sh1);
  assign d_reg  = op_i.dst.base + VREG_W'(j >> op_i.shd);
  assign a_part = part_of(j, op_i.sh2);
  assign b_part = part_of(j, op_i.sh1);

  always_comb begin
    unique case (op_i.act_w)
      EW_8:    elem0 = VL_W'(j) << 5;
      EW_16:   elem0 = VL_W'(j) << 4;
      EW_32:   elem0 = VL_W'(j) << 3;
      EW_64:   elem0 = VL_W'(j) << 2;
      default: elem0 = '0;
    endcase
  end

  // ==========================================================================
  // Hazards
  // ==========================================================================
  logic reads_ok;
  logic write_ok;
  logic rmw_ok;

  assign reads_ok = !(op_i.src2.used && busy_w_i[a_reg]) &&
                    !(op_i.src1.used && !op_i.b_scalar && busy_w_i[b_reg]) &&
                    !(op_i.c_used && busy_w_i[d_reg]) &&
                    !(op_i.v0_rd && busy_w_i[0]);
  assign write_ok = !busy_w_i[d_reg] && !busy_r_i[d_reg];

  // Above SEW 8 the mask bits of neighbouring element groups share a byte,
  // and the lanes merge through c_reg read at issue. The next group waits
  // until the previous one has been written.
  assign rmw_ok = !op_i.mask_rmw || (written_i == issued_i);

  assign uop_valid_o = sel_valid_i && (op_i.cls == CL_ARITH) && (relayout_i == '0) &&
                       reads_ok && write_ok && rmw_ok;

  // ==========================================================================
  // Micro-op
  // ==========================================================================
  always_comb begin
    uop_o              = '0;
    uop_o.id           = sel_i;
    uop_o.last         = last;
    uop_o.op           = op_i.op;
    uop_o.sew          = op_i.sew;
    uop_o.a_w          = op_i.a_w;
    uop_o.d_w          = op_i.d_w;
    uop_o.b_scalar     = op_i.b_scalar;
    uop_o.a_reg        = a_reg;
    uop_o.b_reg        = b_reg;
    uop_o.c_reg        = d_reg;
    uop_o.d_reg        = d_reg;
    uop_o.a_part       = a_part;
    uop_o.b_part       = b_part;
    uop_o.d_half       = op_i.narrow && (op_i.shd != 2'd0) && j[0];
    uop_o.scalar       = op_i.scalar;
    uop_o.elem0        = elem0;
    uop_o.act_w        = op_i.act_w;
    uop_o.vl           = op_i.vl;
    uop_o.vstart       = op_i.vstart;
    uop_o.vm           = op_i.vm;
    uop_o.mask_operand = op_i.mask_operand;
    uop_o.vxrm         = op_i.vxrm;
    uop_o.merge        = op_i.merge[d_reg];
  end

  assign fire_o      = uop_valid_o && uop_ready_i;
  assign fire_id_o   = sel_i;
  assign fire_last_o = last;

endmodule
