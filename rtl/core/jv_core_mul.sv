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
  // M stage: four 32x32 partial products and the sign correction
  // ==========================================================================
  // The high half of a signed product is the unsigned high half minus b for a
  // negative signed a and minus a for a negative signed b.
  logic        a_signed;
  logic        b_signed;
  logic [63:0] pp_ll;
  logic [63:0] pp_lh;
  logic [63:0] pp_hl;
  logic [63:0] pp_hh;
  logic [63:0] correction;

  assign a_signed = (op_i == MUL_HSS) || (op_i == MUL_HSU);
  assign b_signed = (op_i == MUL_HSS);

  assign pp_ll = {32'd0, a_i[31:0]} * {32'd0, b_i[31:0]};
  assign pp_lh = {32'd0, a_i[31:0]} * {32'd0, b_i[63:32]};
  assign pp_hl = {32'd0, a_i[63:32]} * {32'd0, b_i[31:0]};
  assign pp_hh = {32'd0, a_i[63:32]} * {32'd0, b_i[63:32]};

  assign correction = ((a_signed && a_i[63]) ? b_i : 64'd0) +
                      ((b_signed && b_i[63]) ? a_i : 64'd0);

  // ==========================================================================
  // M to W register
  // ==========================================================================
  logic [63:0] ll_q;
  logic [63:0] lh_q;
  logic [63:0] hl_q;
  logic [63:0] hh_q;
  logic [63:0] correction_q;
  mul_op_e     op_q;
  logic        word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_q   <= MUL_LO;
      word_q <= 1'b0;
    end else if (en_i) begin
      op_q   <= op_i;
      word_q <= word_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      ll_q         <= pp_ll;
      lh_q         <= pp_lh;
      hl_q         <= pp_hl;
      hh_q         <= pp_hh;
      correction_q <= correction;
    end
  end

  // ==========================================================================
  // W stage: sum and select
  // ==========================================================================
  logic [127:0] product;
  logic [63:0]  high;

  assign product = {64'd0, ll_q} + {32'd0, lh_q, 32'd0} + {32'd0, hl_q, 32'd0} + {hh_q, 64'd0};
  assign high    = product[127:64] - correction_q;

  always_comb begin
    if (word_q) begin
      result_o = {{32{product[31]}}, product[31:0]};
    end else if (op_q == MUL_LO) begin
      result_o = product[63:0];
    end else begin
      result_o = high;
    end
  end

endmodule
