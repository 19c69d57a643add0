// ============================================================================
// jv_core_alu.sv : Integer ALU for RV64I and the W forms
// ============================================================================

module jv_core_alu
  import jv_core_pkg::*;
(
    input  alu_op_e     op_i,
    input  logic        word_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    output logic [63:0] result_o
);

  logic [63:0] sum;
  logic [63:0] diff;
  logic [5:0]  shamt;
  logic [63:0] shift_in;
  logic [63:0] sll_out;
  logic [63:0] srl_out;
  logic [63:0] sra_out;
  logic [63:0] result;

  assign sum   = a_i + b_i;
  assign diff  = a_i - b_i;
  assign shamt = word_i ? {1'b0, b_i[4:0]} : b_i[5:0];

  // Word shifts operate on the low half, extended to suit the direction
  always_comb begin
    if (!word_i) begin
      shift_in = a_i;
    end else if (op_i == ALU_SRA) begin
      shift_in = {{32{a_i[31]}}, a_i[31:0]};
    end else begin
      shift_in = {32'd0, a_i[31:0]};
    end
  end

  assign sll_out = shift_in << shamt;
  assign srl_out = shift_in >> shamt;
  assign sra_out = $unsigned($signed(shift_in) >>> shamt);

  always_comb begin
    unique case (op_i)
      ALU_ADD:  result = sum;
      ALU_SUB:  result = diff;
      ALU_SLL:  result = sll_out;
      ALU_SLT:  result = {63'd0, $signed(a_i) < $signed(b_i)};
      ALU_SLTU: result = {63'd0, a_i < b_i};
      ALU_XOR:  result = a_i ^ b_i;
      ALU_SRL:  result = srl_out;
      ALU_SRA:  result = sra_out;
      ALU_OR:   result = a_i | b_i;
      ALU_AND:  result = a_i & b_i;
      default:  result = b_i;
    endcase
  end

  assign result_o = word_i ? {{32{result[31]}}, result[31:0]} : result;

endmodule
