// ============================================================================
// jv_core_vset.sv : vsetvl, vsetvli and vsetivli results
// ============================================================================

module jv_core_vset (
    // Funct3 and opcode are known to be vset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [31:0] instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [63:0] rs1_i,
    input  logic [63:0] rs2_i,
    input  logic [63:0] vtype_i,
    input  logic [63:0] vl_i,
    output logic [63:0] vl_o,
    output logic [63:0] vtype_o,
    output logic        vtype_write_o
);

  localparam logic [63:0] VTYPE_VILL = 64'h8000_0000_0000_0000;

  // ==========================================================================
  // Requested type and AVL
  // ==========================================================================
  logic        immediate_avl;
  logic [63:0] requested;
  logic        rs1_zero;
  logic        rd_zero;

  assign immediate_avl = instr_i[31] && instr_i[30];
  assign rs1_zero      = (instr_i[19:15] == 5'd0);
  assign rd_zero       = (instr_i[11:7] == 5'd0);

  always_comb begin
    if (!instr_i[31]) begin
      requested = {53'd0, instr_i[30:20]};
    end else if (instr_i[30]) begin
      requested = {54'd0, instr_i[29:20]};
    end else begin
      requested = rs2_i;
    end
  end

  // ==========================================================================
  // VLMAX of a type, zero when the type is not legal
  // ==========================================================================
  // VLMAX = VLEN / SEW * LMUL with VLEN 256, so its log2 is 5 - vsew + vlmul.
  // Fractional LMUL needs SEW <= ELEN * LMUL with ELEN 64.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [8:0] vlmax_of(logic [63:0] vtype);
    logic [2:0]        sew;
    logic signed [3:0] lmul;
    logic signed [4:0] size_log;
    sew  = vtype[5:3];
    lmul = 4'(signed'(vtype[2:0]));
    if (vtype[63:8] != '0 || sew > 3'd3 || vtype[2:0] == 3'b100) return '0;
    if (lmul < 0 && 4'(signed'({1'b0, sew})) > 4'sd3 + lmul) return '0;
    size_log = 5'sd5 - 5'(signed'({2'b00, sew})) + 5'(lmul);
    return 9'd1 << size_log[3:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [8:0] vlmax_new;
  logic [8:0] vlmax_old;
  logic [63:0] avl;

  assign vlmax_new = vlmax_of(requested);
  assign vlmax_old = vtype_i[63] ? 9'd0 : vlmax_of(vtype_i);
  assign avl       = immediate_avl ? {59'd0, instr_i[19:15]} : rs1_i;

  // ==========================================================================
  // New vl and vtype
  // ==========================================================================
  // With rd and rs1 both x0 the vl is kept, and a type that would change
  // VLMAX sets vill instead, as the reference model does.
  always_comb begin
    vl_o    = '0;
    vtype_o = requested;
    if (vlmax_new == '0) begin
      vtype_o = VTYPE_VILL;
    end else if (!immediate_avl && rs1_zero && rd_zero) begin
      if (vlmax_new != vlmax_old) begin
        vtype_o = VTYPE_VILL;
      end else begin
        vl_o = vl_i;
      end
    end else if (!immediate_avl && rs1_zero) begin
      vl_o = {55'd0, vlmax_new};
    end else begin
      vl_o = (avl > {55'd0, vlmax_new}) ? {55'd0, vlmax_new} : avl;
    end
  end

  assign vtype_write_o = (requested != vtype_i);

endmodule
