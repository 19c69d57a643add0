// ============================================================================
// jv_vlane_div.sv : Iterative radix-2 element divider
// ============================================================================

module jv_vlane_div
  import jv_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        start_i,
    input lop_e        op_i,
    input ew_e         sew_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,

    output logic        busy_o,
    output logic        done_o,
    output logic [63:0] result_o
);

  typedef enum logic [1:0] {
    DIV_IDLE = 2'd0,
    DIV_LOAD = 2'd1,
    DIV_RUN  = 2'd2,
    DIV_NEXT = 2'd3
  } div_state_e;

  // ==========================================================================
  // Element select
  // ==========================================================================
  div_state_e        state_q;
  lop_e              op_q;
  ew_e               sew_q;
  logic       [63:0] a_q;
  logic       [63:0] b_q;
  logic       [ 2:0] element_q;
  logic       [ 6:0] count_q;
  logic       [63:0] quotient_q;
  logic       [63:0] remainder_q;
  logic       [63:0] divisor_q;
  logic              quotient_neg_q;
  logic              remainder_neg_q;
  logic              zero_q;
  logic       [63:0] dividend_q;
  logic       [63:0] result_q;

  logic              is_signed;
  logic       [ 6:0] bits;
  logic       [ 5:0] top;
  logic       [ 2:0] last_element;
  logic       [63:0] mask;
  logic       [63:0] dividend;
  logic       [63:0] divisor;
  logic              dividend_neg;
  logic              divisor_neg;

  assign is_signed = op_q inside {LOP_DIV, LOP_REM};

  // The element in progress sits at the bottom of a_q and b_q, which move
  // down by one element after each result.
  always_comb begin
    case (sew_q)
      EW_8:    last_element = 3'd7;
      EW_16:   last_element = 3'd3;
      EW_32:   last_element = 3'd1;
      default: last_element = 3'd0;
    endcase
    bits         = 7'd8 << sew_q[1:0];
    top          = 6'(bits - 7'd1);
    mask         = (bits == 7'd64) ? '1 : ((64'd1 << bits) - 64'd1);
    dividend     = a_q & mask;
    divisor      = b_q & mask;
    dividend_neg = is_signed && dividend[top];
    divisor_neg  = is_signed && divisor[top];
  end

  // ==========================================================================
  // Iteration
  // ==========================================================================
  // The dividend magnitude is left-aligned in the quotient register, so every
  // width shifts its top bit into the remainder first.
  logic [64:0] trial;
  logic [63:0] quotient;
  logic [63:0] remainder;
  logic [63:0] answer;

  assign trial = {remainder_q, quotient_q[63]} - {1'b0, divisor_q};

  function automatic logic [63:0] align_top(logic [63:0] value, ew_e w);
    case (w)
      EW_8:    return {value[7:0], 56'd0};
      EW_16:   return {value[15:0], 48'd0};
      EW_32:   return {value[31:0], 32'd0};
      default: return value;
    endcase
  endfunction

  always_comb begin
    quotient  = quotient_neg_q ? (~quotient_q + 64'd1) : quotient_q;
    remainder = remainder_neg_q ? (~remainder_q + 64'd1) : remainder_q;
    if (zero_q) begin
      quotient  = '1;
      remainder = dividend_q;
    end
    answer = (op_q inside {LOP_DIV, LOP_DIVU}) ? quotient : remainder;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
    end else begin
      case (state_q)
        DIV_IDLE: if (start_i) state_q <= DIV_LOAD;
        DIV_LOAD: state_q <= DIV_RUN;
        DIV_RUN:  if (count_q == 7'd1) state_q <= DIV_NEXT;
        default:  state_q <= (element_q == last_element) ? DIV_IDLE : DIV_LOAD;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (state_q)
      DIV_IDLE: begin
        if (start_i) begin
          op_q      <= op_i;
          sew_q     <= sew_i;
          a_q       <= a_i;
          b_q       <= b_i;
          element_q <= '0;
        end
      end
      DIV_LOAD: begin
        count_q         <= bits;
        quotient_q      <= align_top(dividend_neg ? (~dividend + 64'd1) : dividend, sew_q);
        remainder_q     <= '0;
        divisor_q       <= divisor_neg ? ((~divisor + 64'd1) & mask) : divisor;
        quotient_neg_q  <= dividend_neg != divisor_neg;
        remainder_neg_q <= dividend_neg;
        zero_q          <= divisor == '0;
        dividend_q      <= dividend;
      end
      DIV_RUN: begin
        count_q <= count_q - 7'd1;
        if (!trial[64]) begin
          remainder_q <= trial[63:0];
          quotient_q  <= {quotient_q[62:0], 1'b1};
        end else begin
          remainder_q <= {remainder_q[62:0], quotient_q[63]};
          quotient_q  <= {quotient_q[62:0], 1'b0};
        end
      end
      default: begin
        case (sew_q)
          EW_8: begin
            a_q      <= a_q >> 8;
            b_q      <= b_q >> 8;
            result_q <= {answer[7:0], result_q[63:8]};
          end
          EW_16: begin
            a_q      <= a_q >> 16;
            b_q      <= b_q >> 16;
            result_q <= {answer[15:0], result_q[63:16]};
          end
          EW_32: begin
            a_q      <= a_q >> 32;
            b_q      <= b_q >> 32;
            result_q <= {answer[31:0], result_q[63:32]};
          end
          default: result_q <= answer;
        endcase
        element_q <= element_q + 3'd1;
      end
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  logic done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= state_q == DIV_NEXT && element_q == last_element;
    end
  end

  assign busy_o   = state_q != DIV_IDLE || done_q;
  assign done_o   = done_q;
  assign result_o = result_q;

endmodule
