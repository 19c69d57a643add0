// ============================================================================
// jv_core_div.sv : Iterative radix-2 divider for the M extension
// ============================================================================

module jv_core_div
  import jv_core_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic        kill_i,
    input  logic        ack_i,
    input  div_op_e     op_i,
    input  logic        word_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    output logic        busy_o,
    output logic        done_o,
    output logic [63:0] result_o
);

  typedef enum logic [1:0] {
    DIV_IDLE = 2'd0,
    DIV_RUN  = 2'd1,
    DIV_DONE = 2'd2
  } div_state_e;

  // ==========================================================================
  // Operand preparation
  // ==========================================================================
  // Word forms divide the extended 32-bit operands as 64-bit values; the low
  // word of that result, sign-extended, is the W-form result in every case.
  logic        is_signed;
  logic [63:0] dividend;
  logic [63:0] divisor;
  logic        dividend_neg;
  logic        divisor_neg;

  assign is_signed = (op_i == DIV_DIV) || (op_i == DIV_REM);

  always_comb begin
    if (word_i) begin
      dividend = is_signed ? {{32{a_i[31]}}, a_i[31:0]} : {32'd0, a_i[31:0]};
      divisor  = is_signed ? {{32{b_i[31]}}, b_i[31:0]} : {32'd0, b_i[31:0]};
    end else begin
      dividend = a_i;
      divisor  = b_i;
    end
  end

  assign dividend_neg = is_signed && dividend[63];
  assign divisor_neg  = is_signed && divisor[63];

  // ==========================================================================
  // Iteration
  // ==========================================================================
  div_state_e  state_q;
  logic [6:0]  count_q;
  logic [63:0] quotient_q;
  logic [63:0] remainder_q;
  logic [63:0] divisor_q;
  logic        quot_neg_q;
  logic        rem_neg_q;
  logic        want_rem_q;
  logic        word_q;
  logic        by_zero_q;
  logic [63:0] dividend_q;

  logic [64:0] partial;
  logic [64:0] trial;

  assign partial = {remainder_q, quotient_q[63]};
  assign trial   = partial - {1'b0, divisor_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= DIV_IDLE;
      count_q     <= '0;
      quotient_q  <= '0;
      remainder_q <= '0;
      divisor_q   <= '0;
      quot_neg_q  <= 1'b0;
      rem_neg_q   <= 1'b0;
      want_rem_q  <= 1'b0;
      word_q      <= 1'b0;
      by_zero_q   <= 1'b0;
      dividend_q  <= '0;
    end else if (kill_i) begin
      state_q <= DIV_IDLE;
    end else begin
      unique case (state_q)
        DIV_IDLE: begin
          if (start_i) begin
            state_q     <= DIV_RUN;
            count_q     <= 7'd64;
            quotient_q  <= dividend_neg ? (~dividend + 64'd1) : dividend;
            remainder_q <= '0;
            divisor_q   <= divisor_neg ? (~divisor + 64'd1) : divisor;
            quot_neg_q  <= dividend_neg ^ divisor_neg;
            rem_neg_q   <= dividend_neg;
            want_rem_q  <= (op_i == DIV_REM) || (op_i == DIV_REMU);
            word_q      <= word_i;
            by_zero_q   <= (divisor == '0);
            dividend_q  <= dividend;
          end
        end
        DIV_RUN: begin
          if (!trial[64]) begin
            remainder_q <= trial[63:0];
            quotient_q  <= {quotient_q[62:0], 1'b1};
          end else begin
            remainder_q <= partial[63:0];
            quotient_q  <= {quotient_q[62:0], 1'b0};
          end
          count_q <= count_q - 7'd1;
          if (count_q == 7'd1) begin
            state_q <= DIV_DONE;
          end
        end
        default: begin
          if (ack_i) begin
            state_q <= DIV_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  // Division by zero returns all ones and the dividend. Signed overflow needs
  // no special case, because the negated magnitude wraps to the dividend.
  logic [63:0] quotient;
  logic [63:0] remainder;
  logic [63:0] result;

  always_comb begin
    if (by_zero_q) begin
      quotient  = '1;
      remainder = dividend_q;
    end else begin
      quotient  = quot_neg_q ? (~quotient_q + 64'd1) : quotient_q;
      remainder = rem_neg_q ? (~remainder_q + 64'd1) : remainder_q;
    end
    result = want_rem_q ? remainder : quotient;
  end

  assign result_o = word_q ? {{32{result[31]}}, result[31:0]} : result;
  assign busy_o   = (state_q != DIV_IDLE);
  assign done_o   = (state_q == DIV_DONE);

endmodule
