// ============================================================================
// jv_vlane_fxp.sv : Fixed-point add, average, shift and clip
// ============================================================================

module jv_vlane_fxp
  import jv_vec_pkg::*;
  import jv_vlane_pkg::*;
(
    input logic clk_i,

    // First stage, operands at the compute width
    input lop_e        op_i,
    input ew_e         width_i,
    input logic [ 1:0] vxrm_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,

    // ALU adder and shifter on the same operands
    input logic [63:0] sum_i,
    input logic [ 7:0] carry_i,
    input logic [63:0] shifted_i,
    input logic [ 7:0] round_half_i,
    input logic [ 7:0] round_sticky_i,

    // Second stage, one cycle later
    output logic [63:0] result_o,
    output logic [ 7:0] sat_o
);

  // ==========================================================================
  // Element step before rounding
  // ==========================================================================
  // Returns {saturated, round increment, value}. Values sit in the low bits.
  function automatic logic [65:0] element(
      lop_e op, logic [1:0] vxrm, logic [63:0] a, logic [63:0] b, logic [63:0] sum, logic carry,
      logic [63:0] shifted, logic half, logic sticky, int unsigned bits);
    logic [63:0] mask;
    logic [63:0] max_s;
    logic [63:0] min_s;
    logic        sign_a;
    logic        sign_b;
    logic        sign_s;
    logic        top;
    logic        over;
    logic [63:0] value;
    logic        increment;
    logic        sat;

    mask      = (bits == 64) ? '1 : ((64'd1 << bits) - 64'd1);
    max_s     = mask >> 1;
    min_s     = mask & ~max_s;
    sign_a    = a[bits-1];
    sign_b    = b[bits-1];
    sign_s    = sum[bits-1];
    value     = sum & mask;
    increment = 1'b0;
    sat       = 1'b0;
    top       = 1'b0;
    over      = 1'b0;

    case (op)
      LOP_SADDU: begin
        sat   = carry;
        value = sat ? mask : value;
      end
      LOP_SSUBU: begin
        sat   = !carry;
        value = sat ? '0 : value;
      end
      LOP_SADD, LOP_SSUB: begin
        over  = (op == LOP_SADD) ? (sign_a == sign_b) : (sign_a != sign_b);
        sat   = over && (sign_s != sign_a);
        value = sat ? (sign_a ? min_s : max_s) : value;
      end
      LOP_AADDU, LOP_AADD, LOP_ASUBU, LOP_ASUB: begin
        case (op)
          LOP_AADDU: top = carry;
          LOP_AADD:  top = sign_a ^ sign_b ^ carry;
          LOP_ASUBU: top = !carry;
          default:   top = sign_a ^ !sign_b ^ carry;
        endcase
        value     = ((sum & mask) >> 1) | (top ? (64'd1 << (bits - 1)) : '0);
        increment = round_increment(vxrm, sum[0], 1'b0, sum[1]);
      end
      default: begin
        value     = shifted & mask;
        increment = round_increment(vxrm, half, sticky, shifted[0]);
      end
    endcase
    return {sat, increment, value};
  endfunction

  // ==========================================================================
  // First stage
  // ==========================================================================
  logic [63:0] value;
  logic [ 7:0] increment;
  logic [ 7:0] sat;

  always_comb begin
    logic [65:0] step;
    value     = '0;
    increment = '0;
    sat       = '0;
    case (width_i)
      EW_8: begin
        for (int j = 0; j < 8; j++) begin
          step = element(
            op_i,
            vxrm_i,
            64'(a_i[8*j+:8]),
            64'(b_i[8*j+:8]),
            64'(sum_i[8*j+:8]),
            carry_i[j],
            64'(shifted_i[8*j+:8]),
            round_half_i[j],
            round_sticky_i[j],
            8
          );
          value[8*j+:8] = step[7:0];
          increment[j] = step[64];
          sat[j] = step[65];
        end
      end
      EW_16: begin
        for (int j = 0; j < 4; j++) begin
          step = element(
            op_i,
            vxrm_i,
            64'(a_i[16*j+:16]),
            64'(b_i[16*j+:16]),
            64'(sum_i[16*j+:16]),
            carry_i[j],
            64'(shifted_i[16*j+:16]),
            round_half_i[j],
            round_sticky_i[j],
            16
          );
          value[16*j+:16] = step[15:0];
          increment[j] = step[64];
          sat[j] = step[65];
        end
      end
      EW_32: begin
        for (int j = 0; j < 2; j++) begin
          step = element(
            op_i,
            vxrm_i,
            64'(a_i[32*j+:32]),
            64'(b_i[32*j+:32]),
            64'(sum_i[32*j+:32]),
            carry_i[j],
            64'(shifted_i[32*j+:32]),
            round_half_i[j],
            round_sticky_i[j],
            32
          );
          value[32*j+:32] = step[31:0];
          increment[j] = step[64];
          sat[j] = step[65];
        end
      end
      default: begin
        step = element(
          op_i,
          vxrm_i,
          a_i,
          b_i,
          sum_i,
          carry_i[0],
          shifted_i,
          round_half_i[0],
          round_sticky_i[0],
          64
        );
        value = step[63:0];
        increment[0] = step[64];
        sat[0] = step[65];
      end
    endcase
  end

  lop_e        op_q;
  ew_e         width_q;
  logic [63:0] value_q;
  logic [ 7:0] increment_q;
  logic [ 7:0] sat_q;

  always_ff @(posedge clk_i) begin
    op_q        <= op_i;
    width_q     <= width_i;
    value_q     <= value;
    increment_q <= increment;
    sat_q       <= sat;
  end

  // ==========================================================================
  // Second stage: round and clip
  // ==========================================================================
  // Clipping narrows each element of width 2 SEW in place, into its low half
  function automatic logic [64:0] clip(logic [63:0] wide, logic is_signed, int unsigned bits);
    logic [63:0] half_mask;
    logic [63:0] high;
    logic [63:0] max_value;
    logic [63:0] min_value;
    logic        sign;
    logic        over;
    half_mask = (64'd1 << (bits / 2)) - 64'd1;
    sign      = wide[bits-1];
    if (is_signed) begin
      max_value = half_mask >> 1;
      min_value = half_mask & ~max_value;
      high      = (wide >> (bits / 2 - 1)) & ((64'd1 << (bits / 2 + 1)) - 64'd1);
      over      = !(high == '0 || high == ((64'd1 << (bits / 2 + 1)) - 64'd1));
      return {over, over ? (sign ? min_value : max_value) : (wide & half_mask)};
    end
    high = (wide & ((64'd1 << bits) - 64'd1)) >> (bits / 2);
    over = high != '0;
    return {over, over ? half_mask : (wide & half_mask)};
  endfunction

  logic [71:0] rounded;

  assign rounded = simd_add(value_q, '0, increment_q, width_q);

  always_comb begin
    logic [64:0] clipped;
    logic        is_signed;
    result_o  = rounded[63:0];
    sat_o     = sat_q;
    is_signed = op_q == LOP_NCLIP;
    if (op_q inside {LOP_NCLIPU, LOP_NCLIP}) begin
      result_o = '0;
      case (width_q)
        EW_16: begin
          for (int j = 0; j < 4; j++) begin
            clipped            = clip(64'(rounded[16*j+:16]), is_signed, 16);
            result_o[16*j+:16] = clipped[15:0];
            sat_o[j]           = clipped[64];
          end
        end
        EW_32: begin
          for (int j = 0; j < 2; j++) begin
            clipped            = clip(64'(rounded[32*j+:32]), is_signed, 32);
            result_o[32*j+:32] = clipped[31:0];
            sat_o[j]           = clipped[64];
          end
        end
        default: begin
          clipped  = clip(rounded[63:0], is_signed, 64);
          result_o = clipped[63:0];
          sat_o[0] = clipped[64];
        end
      endcase
    end
  end

endmodule
