// ============================================================================
// jv_amo_alu.sv : RV64A atomic operation datapath
// ============================================================================

module jv_amo_alu (
    input  jv_pkg::op_e  op_i,
    // Word form operates on the low 32 bits and sign-extends the result
    input  logic         word_i,
    input  logic [63:0]  mem_i,
    input  logic [63:0]  operand_i,
    output logic [63:0]  result_o
);

  import jv_pkg::*;

  logic [63:0] a;
  logic [63:0] b;
  logic [64:0] a_ext;
  logic [64:0] b_ext;
  logic        less_signed;
  logic        less_unsigned;
  logic [63:0] sum;
  logic [63:0] result;

  // Operands in 64-bit form
  always_comb begin
    if (word_i) begin
      a = {{32{mem_i[31]}}, mem_i[31:0]};
      b = {{32{operand_i[31]}}, operand_i[31:0]};
    end else begin
      a = mem_i;
      b = operand_i;
    end
  end

  // Compare with one extra bit so a single subtract gives both orders
  always_comb begin
    if (word_i) begin
      a_ext = {1'b0, 32'd0, a[31:0]};
      b_ext = {1'b0, 32'd0, b[31:0]};
    end else begin
      a_ext = {1'b0, a};
      b_ext = {1'b0, b};
    end
  end

  assign less_unsigned = (a_ext < b_ext);
  assign less_signed   = ($signed(a) < $signed(b));
  assign sum           = a + b;

  always_comb begin
    unique case (op_i)
      OP_AMOSWAP: result = b;
      OP_AMOADD:  result = sum;
      OP_AMOXOR:  result = a ^ b;
      OP_AMOAND:  result = a & b;
      OP_AMOOR:   result = a | b;
      OP_AMOMIN:  result = less_signed ? a : b;
      OP_AMOMAX:  result = less_signed ? b : a;
      OP_AMOMINU: result = less_unsigned ? a : b;
      OP_AMOMAXU: result = less_unsigned ? b : a;
      default:    result = b;
    endcase
  end

  assign result_o = word_i ? {{32{result[31]}}, result[31:0]} : result;

endmodule
