// ============================================================================
// jv_core_mul.sv : Pipelined 64x64 multiplier, M and W stages
// ============================================================================

module jv_core_mul
  import jv_core_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // M stage operands, captured into W when en_i is high
    input  logic        en_i,
    input  mul_op_e     op_i,
    input  logic        word_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    // W stage result
    output logic [63:0] result_o
);

  // ==========================================================================
  // Radix-4 Booth rows
  // ==========================================================================
  // Both operands are extended to 65-bit signed values, so one encoding
  // serves every signedness. The 33 digits of b select 0, a or 2a, and a
  // negative digit inverts its row and adds one at the row's lowest bit.
  localparam int unsigned DIGITS = 33;
  localparam int unsigned ROW_W  = 66;
  localparam int unsigned PROD_W = 128;

  // Each row's sign extension is replaced by its inverted sign bit plus
  // this constant, the sum of -2^(65+2j) over all rows.
  function automatic logic [PROD_W-1:0] sign_constant();
    logic [PROD_W-1:0] sum;
    sum = '0;
    for (int j = 0; j < DIGITS; j++) begin
      if (ROW_W - 1 + 2 * j < PROD_W) begin
        sum = sum - (PROD_W'(1) << (ROW_W - 1 + 2 * j));
      end
    end
    return sum;
  endfunction

  localparam logic [PROD_W-1:0] SIGN_CONSTANT = sign_constant();

  logic                          a_signed;
  logic                          b_signed;
  logic [ROW_W-1:0]              multiplicand;
  logic [2*DIGITS:0]             multiplier;
  logic [DIGITS-1:0][ROW_W-1:0]  row;
  logic [PROD_W-1:0]             negate;

  assign a_signed = (op_i == MUL_HSS) || (op_i == MUL_HSU);
  assign b_signed = (op_i == MUL_HSS);

  assign multiplicand = {{2{a_signed && a_i[63]}}, a_i};
  assign multiplier   = {{2{b_signed && b_i[63]}}, b_i, 1'b0};

  always_comb begin
    negate = '0;
    for (int j = 0; j < DIGITS; j++) begin
      logic [2:0]       digit;
      logic             one;
      logic             two;
      logic             neg;
      logic [ROW_W-1:0] magnitude;
      digit     = multiplier[2*j+:3];
      one       = digit[1] ^ digit[0];
      two       = (digit == 3'b100) || (digit == 3'b011);
      neg       = digit[2] && !(digit[1] && digit[0]);
      magnitude = ({ROW_W{one}} & multiplicand) |
                  ({ROW_W{two}} & {multiplicand[ROW_W-2:0], 1'b0});
      row[j]    = magnitude ^ {ROW_W{neg}};
      row[j][ROW_W-1] = !row[j][ROW_W-1];
      negate[2*j] = neg;
    end
  end

  // ==========================================================================
  // M stage: sum and select
  // ==========================================================================
  logic [PROD_W-1:0] product;
  logic [63:0]       result;

  always_comb begin
    product = SIGN_CONSTANT + negate;
    for (int j = 0; j < DIGITS; j++) begin
      product = product + (PROD_W'(row[j]) << (2 * j));
    end
  end

  always_comb begin
    if (word_i) begin
      result = {{32{product[31]}}, product[31:0]};
    end else if (op_i == MUL_LO) begin
      result = product[63:0];
    end else begin
      result = product[127:64];
    end
  end

  // ==========================================================================
  // M to W register
  // ==========================================================================
  logic [63:0] result_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (en_i) begin
      result_q <= result;
    end
  end

  assign result_o = result_q;

endmodule
