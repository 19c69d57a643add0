// ============================================================================
// jv_vlane_mac.sv : Two-slice multiply-accumulate unit of one lane
// ============================================================================

module jv_vlane_mac
  import jv_vec_pkg::*;
  import jv_vlane_pkg::*;
(
    input logic clk_i,

    // First stage
    input lop_e        op_i,
    input ew_e         sew_i,
    input logic        wide_i,
    input logic        pass2_i,
    input logic [ 1:0] vxrm_i,
    input logic        a_half_i,
    input logic        b_half_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,
    input logic [63:0] c_i,

    // Third stage, two cycles later
    output logic [63:0] result_o,
    output logic [ 7:0] sat_o
);

  localparam int unsigned SUBS = 8;
  localparam int unsigned SUB_W = 17;
  localparam int unsigned PART_W = 2 * SUB_W;
  localparam int unsigned PROD_W = 128;

  typedef struct packed {
    lop_e       op;
    ew_e        sew;
    logic       wide;
    logic       pass2;
    logic [1:0] vxrm;
  } ctrl_t;

  typedef struct packed {
    lop_e       op;
    ew_e        sew;
    logic       wide;
    logic [1:0] vxrm;
  } late_t;

  // ==========================================================================
  // Operand roles and signedness
  // ==========================================================================
  // vmadd and vnmsub multiply the old destination and add vs2
  logic        multiply_c;
  logic [63:0] x;
  logic [63:0] y;
  logic [63:0] addend;
  logic [31:0] x_half;
  logic [31:0] y_half;
  logic        x_signed;
  logic        y_signed;

  assign multiply_c = op_i inside {LOP_MADD, LOP_NMSUB};
  assign x          = multiply_c ? c_i : a_i;
  assign y          = b_i;
  assign addend     = multiply_c ? a_i : c_i;
  assign x_half     = a_half_i ? x[63:32] : x[31:0];
  assign y_half     = b_half_i ? y[63:32] : y[31:0];

  always_comb begin
    case (op_i)
      LOP_MULH, LOP_SMUL: {x_signed, y_signed} = 2'b11;
      LOP_MULHSU:         {x_signed, y_signed} = 2'b10;
      LOP_WMACCSU:        {x_signed, y_signed} = 2'b01;
      LOP_WMACCUS:        {x_signed, y_signed} = 2'b10;
      LOP_MUL, LOP_MACC:  {x_signed, y_signed} = {2{wide_i}};
      default:            {x_signed, y_signed} = 2'b00;
    endcase
  end

  // ==========================================================================
  // Stage 1: sub-multiplier operands and products
  // ==========================================================================
  // Eight 17x17 signed multipliers. At SEW 8 and 16 each one takes one
  // element. At SEW 32 four of them form one 32x32 product, and SEW 64 takes
  // a second pass for the upper cross term.
  logic signed [SUB_W-1:0] sub_x[SUBS];
  logic signed [SUB_W-1:0] sub_y[SUBS];

  function automatic logic [SUB_W-1:0] extend(logic [15:0] value, int unsigned bits,
                                              logic is_signed);
    logic [SUB_W-1:0] wide;
    wide = '0;
    for (int i = 0; i < SUB_W; i++) begin
      if (i < bits) begin
        wide[i] = value[i];
      end else begin
        wide[i] = is_signed && value[bits-1];
      end
    end
    return wide;
  endfunction

  always_comb begin
    for (int m = 0; m < SUBS; m++) begin
      sub_x[m] = '0;
      sub_y[m] = '0;
    end
    case (sew_i)
      EW_8: begin
        for (int m = 0; m < 8; m++) begin
          if (wide_i) begin
            if (m < 4) begin
              sub_x[m] = extend({8'd0, x_half[8*m+:8]}, 8, x_signed);
              sub_y[m] = extend({8'd0, y_half[8*m+:8]}, 8, y_signed);
            end
          end else begin
            sub_x[m] = extend({8'd0, x[8*m+:8]}, 8, x_signed);
            sub_y[m] = extend({8'd0, y[8*m+:8]}, 8, y_signed);
          end
        end
      end
      EW_16: begin
        for (int m = 0; m < 4; m++) begin
          if (wide_i) begin
            if (m < 2) begin
              sub_x[m] = extend(x_half[16*m+:16], 16, x_signed);
              sub_y[m] = extend(y_half[16*m+:16], 16, y_signed);
            end
          end else begin
            sub_x[m] = extend(x[16*m+:16], 16, x_signed);
            sub_y[m] = extend(y[16*m+:16], 16, y_signed);
          end
        end
      end
      EW_32: begin
        for (int s = 0; s < 2; s++) begin
          logic [31:0] slice_x;
          logic [31:0] slice_y;
          slice_x = wide_i ? ((s == 0) ? x_half : '0) : x[32*s+:32];
          slice_y = wide_i ? ((s == 0) ? y_half : '0) : y[32*s+:32];
          sub_x[4*s+0] = extend(slice_x[15:0], 16, 1'b0);
          sub_y[4*s+0] = extend(slice_y[15:0], 16, 1'b0);
          sub_x[4*s+1] = extend(slice_x[15:0], 16, 1'b0);
          sub_y[4*s+1] = extend(slice_y[31:16], 16, y_signed);
          sub_x[4*s+2] = extend(slice_x[31:16], 16, x_signed);
          sub_y[4*s+2] = extend(slice_y[15:0], 16, 1'b0);
          sub_x[4*s+3] = extend(slice_x[31:16], 16, x_signed);
          sub_y[4*s+3] = extend(slice_y[31:16], 16, y_signed);
        end
      end
      default: begin
        for (int s = 0; s < 2; s++) begin
          logic [31:0] slice_x;
          logic [31:0] slice_y;
          if (!pass2_i) begin
            slice_x = x[31:0];
            slice_y = (s == 0) ? y[31:0] : y[63:32];
          end else begin
            slice_x = (s == 0) ? '0 : x[63:32];
            slice_y = (s == 0) ? '0 : y[31:0];
          end
          sub_x[4*s+0] = extend(slice_x[15:0], 16, 1'b0);
          sub_y[4*s+0] = extend(slice_y[15:0], 16, 1'b0);
          sub_x[4*s+1] = extend(slice_x[15:0], 16, 1'b0);
          sub_y[4*s+1] = extend(slice_y[31:16], 16, 1'b0);
          sub_x[4*s+2] = extend(slice_x[31:16], 16, 1'b0);
          sub_y[4*s+2] = extend(slice_y[15:0], 16, 1'b0);
          sub_x[4*s+3] = extend(slice_x[31:16], 16, 1'b0);
          sub_y[4*s+3] = extend(slice_y[31:16], 16, 1'b0);
        end
      end
    endcase
  end

  logic  [PART_W-1:0] part_q    [SUBS];
  ctrl_t              ctrl1_q;
  logic  [      63:0] addend1_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < SUBS; m++) begin
      part_q[m] <= PART_W'(sub_x[m] * sub_y[m]);
    end
    ctrl1_q   <= '{op: op_i, sew: sew_i, wide: wide_i, pass2: pass2_i, vxrm: vxrm_i};
    addend1_q <= addend;
  end

  // ==========================================================================
  // Stage 2: combine the products
  // ==========================================================================
  logic  [      63:0] term        [SUBS];
  logic  [      63:0] slice_sum   [   2];
  logic  [PROD_W-1:0] product;
  logic  [PROD_W-1:0] product_q;
  logic  [      63:0] low_product;
  late_t              ctrl2_q;
  logic  [      63:0] addend2_q;

  always_comb begin
    for (int m = 0; m < SUBS; m++) begin
      term[m] = {{(64 - PART_W) {part_q[m][PART_W-1]}}, part_q[m]};
    end
    for (int s = 0; s < 2; s++) begin
      slice_sum[s] = term[4*s] + (term[4*s+1] << 16) + (term[4*s+2] << 16) + (term[4*s+3] << 32);
    end
    low_product = ctrl1_q.pass2 ? product_q[63:0] : slice_sum[0];
    product     = '0;
    case (ctrl1_q.sew)
      EW_8: begin
        for (int m = 0; m < 8; m++) begin
          product[16*m+:16] = part_q[m][15:0];
        end
      end
      EW_16: begin
        for (int m = 0; m < 4; m++) begin
          product[32*m+:32] = part_q[m][31:0];
        end
      end
      EW_32: product = {slice_sum[1], slice_sum[0]};
      default: begin
        // The cross term of either pass only reaches the upper half
        product[31:0]  = low_product[31:0];
        product[63:32] = low_product[63:32] + slice_sum[1][31:0];
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    product_q <= product;
    ctrl2_q   <= '{op: ctrl1_q.op, sew: ctrl1_q.sew, wide: ctrl1_q.wide, vxrm: ctrl1_q.vxrm};
    addend2_q <= addend1_q;
  end

  // ==========================================================================
  // Stage 3: accumulate, high half, vsmul
  // ==========================================================================
  logic        accumulate;
  logic        negate;
  logic        high;
  ew_e         result_w;
  logic [63:0] formatted;
  logic [71:0] total;

  assign accumulate = ctrl2_q.op inside {LOP_MACC, LOP_NMSAC, LOP_MADD, LOP_NMSUB, LOP_WMACCSU,
                                         LOP_WMACCUS, LOP_WMACCU};
  assign negate = ctrl2_q.op inside {LOP_NMSAC, LOP_NMSUB};
  assign high = ctrl2_q.op inside {LOP_MULH, LOP_MULHU, LOP_MULHSU} && !ctrl2_q.wide;
  assign result_w = ctrl2_q.wide ? ew_wider(ctrl2_q.sew) : ctrl2_q.sew;

  always_comb begin
    formatted = product_q[63:0];
    if (!ctrl2_q.wide) begin
      case (ctrl2_q.sew)
        EW_8: begin
          for (int j = 0; j < 8; j++) begin
            formatted[8*j+:8] = high ? product_q[16*j+8+:8] : product_q[16*j+:8];
          end
        end
        EW_16: begin
          for (int j = 0; j < 4; j++) begin
            formatted[16*j+:16] = high ? product_q[32*j+16+:16] : product_q[32*j+:16];
          end
        end
        EW_32: begin
          for (int j = 0; j < 2; j++) begin
            formatted[32*j+:32] = high ? product_q[64*j+32+:32] : product_q[64*j+:32];
          end
        end
        default: formatted = product_q[63:0];
      endcase
    end
  end

  assign total = simd_add(
      accumulate ? addend2_q : '0, negate ? ~formatted : formatted, {8{negate}}, result_w
  );

  // vsmul: round the 2 SEW product right by SEW - 1, then clip
  function automatic logic [32:0] fractional(logic [63:0] full, logic [1:0] vxrm,
                                             int unsigned bits);
    logic [63:0] shifted;
    logic [63:0] value;
    logic [63:0] mask;
    logic [63:0] max_value;
    logic        sat;
    mask      = (64'd1 << bits) - 64'd1;
    max_value = mask >> 1;
    shifted   = full >> (bits - 1);
    value     = (shifted + 64'(round_bit(vxrm, full, 6'(bits - 1)))) & ((mask << 1) | 64'd1);
    sat       = value[bits] != value[bits-1];
    value     = sat ? max_value : (value & mask);
    return {sat, value[31:0]};
  endfunction

  logic [63:0] smul_result;
  logic [ 7:0] smul_sat;

  always_comb begin
    logic [32:0] step;
    smul_result = '0;
    smul_sat    = '0;
    case (ctrl2_q.sew)
      EW_8: begin
        for (int j = 0; j < 8; j++) begin
          step                = fractional(64'(product_q[16*j+:16]), ctrl2_q.vxrm, 8);
          smul_result[8*j+:8] = step[7:0];
          smul_sat[j]         = step[32];
        end
      end
      EW_16: begin
        for (int j = 0; j < 4; j++) begin
          step                  = fractional(64'(product_q[32*j+:32]), ctrl2_q.vxrm, 16);
          smul_result[16*j+:16] = step[15:0];
          smul_sat[j]           = step[32];
        end
      end
      default: begin
        for (int j = 0; j < 2; j++) begin
          step                  = fractional(product_q[64*j+:64], ctrl2_q.vxrm, 32);
          smul_result[32*j+:32] = step[31:0];
          smul_sat[j]           = step[32];
        end
      end
    endcase
  end

  assign result_o = (ctrl2_q.op == LOP_SMUL) ? smul_result : total[63:0];

  // Carry-outs of the accumulate are not needed
  logic unused_carry;
  assign unused_carry = ^total[71:64];
  assign sat_o    = (ctrl2_q.op == LOP_SMUL) ? smul_sat : '0;

endmodule
