// ============================================================================
// jv_vlane_alu.sv : SIMD integer ALU of one lane
// ============================================================================

module jv_vlane_alu
  import jv_vec_pkg::*;
  import jv_vlane_pkg::*;
(
    input lop_e            op_i,
    input ew_e             width_i,
    input ow_e             a_w_i,
    input logic [     2:0] a_part_i,
    input logic            vm_i,
    input logic [    63:0] a_i,
    input logic [    63:0] b_i,
    input logic [    63:0] a_raw_i,
    input logic [     7:0] v0_i,
    input logic [VL_W-1:0] index_i,

    output logic [63:0] result_o,
    output logic [ 7:0] flag_o,

    // Shared with the fixed-point unit
    output logic [63:0] sum_o,
    output logic [ 7:0] carry_o,
    output logic [63:0] shifted_o,
    output logic [ 7:0] round_half_o,
    output logic [ 7:0] round_sticky_o
);

  // ==========================================================================
  // Add, subtract and compare
  // ==========================================================================
  logic        subtract;
  logic        reverse;
  logic [ 7:0] carry_in;
  logic [63:0] add_x;
  logic [63:0] add_y;
  logic [71:0] add_out;
  logic [63:0] sum;
  logic [ 7:0] carry_out;

  always_comb begin
    subtract = op_i inside {LOP_SUB, LOP_WSUBU, LOP_RSUB, LOP_SBC, LOP_MSBC, LOP_MINU, LOP_MIN,
                            LOP_MAXU, LOP_MAX, LOP_MSEQ, LOP_MSNE, LOP_MSLTU, LOP_MSLT,
                            LOP_MSLEU, LOP_MSLE, LOP_MSGTU, LOP_MSGT, LOP_SSUBU, LOP_SSUB,
                            LOP_ASUBU, LOP_ASUB};
    reverse = op_i == LOP_RSUB;
    add_x = reverse ? b_i : a_i;
    add_y = reverse ? ~a_i : (subtract ? ~b_i : b_i);
    case (op_i)
      LOP_ADC:  carry_in = v0_i;
      LOP_SBC:  carry_in = ~v0_i;
      LOP_MADC: carry_in = vm_i ? 8'h00 : v0_i;
      LOP_MSBC: carry_in = vm_i ? 8'hff : ~v0_i;
      default:  carry_in = {8{subtract}};
    endcase
  end

  assign add_out   = simd_add(add_x, add_y, carry_in, width_i);
  assign sum       = add_out[63:0];
  assign carry_out = add_out[71:64];
  assign sum_o     = sum;
  assign carry_o   = carry_out;

  // Per element relations of a and b
  logic [7:0] equal;
  logic [7:0] less_u;
  logic [7:0] less_s;

  always_comb begin
    logic [7:0] byte_equal;
    for (int i = 0; i < 8; i++) begin
      byte_equal[i] = a_i[8*i+:8] == b_i[8*i+:8];
    end
    equal  = '0;
    less_u = '0;
    less_s = '0;
    case (width_i)
      EW_8: begin
        for (int j = 0; j < 8; j++) begin
          equal[j]  = byte_equal[j];
          less_u[j] = !carry_out[j];
          less_s[j] = (a_i[8*j+7] != b_i[8*j+7]) ? a_i[8*j+7] : sum[8*j+7];
        end
      end
      EW_16: begin
        for (int j = 0; j < 4; j++) begin
          equal[j]  = &byte_equal[2*j+:2];
          less_u[j] = !carry_out[j];
          less_s[j] = (a_i[16*j+15] != b_i[16*j+15]) ? a_i[16*j+15] : sum[16*j+15];
        end
      end
      EW_32: begin
        for (int j = 0; j < 2; j++) begin
          equal[j]  = &byte_equal[4*j+:4];
          less_u[j] = !carry_out[j];
          less_s[j] = (a_i[32*j+31] != b_i[32*j+31]) ? a_i[32*j+31] : sum[32*j+31];
        end
      end
      default: begin
        equal[0]  = &byte_equal;
        less_u[0] = !carry_out[0];
        less_s[0] = (a_i[63] != b_i[63]) ? a_i[63] : sum[63];
      end
    endcase
  end

  // ==========================================================================
  // Shifts
  // ==========================================================================
  // One logarithmic right shifter serves every width. Left shifts reverse the
  // word on the way in and out. Rounding of the fixed-point shifts needs the
  // last bit shifted out (half) and the OR of the ones below it (sticky),
  // which are collected stage by stage as the low bits drop out.
  localparam int unsigned STAGES = 6;

  logic        shift_left;
  logic        shift_arith;
  logic [63:0] shift_word  [STAGES+1];
  logic [63:0] stage_keep  [  STAGES];
  logic [ 5:0] byte_amount [       8];
  logic [ 5:0] lane_amount [       8];
  logic [ 7:0] byte_sign;
  logic [63:0] fill;

  assign shift_left  = op_i == LOP_SLL;
  assign shift_arith = op_i inside {LOP_SRA, LOP_NSRA, LOP_SSRA, LOP_NCLIP};

  function automatic logic [63:0] reverse64(logic [63:0] word);
    logic [63:0] reversed;
    for (int i = 0; i < 64; i++) begin
      reversed[i] = word[63-i];
    end
    return reversed;
  endfunction

  // Amount and sign of the element that holds each byte
  always_comb begin
    for (int k = 0; k < 8; k++) begin
      case (width_i)
        EW_8: begin
          byte_amount[k] = {3'd0, b_i[8*k+:3]};
          byte_sign[k]   = a_i[8*k+7];
        end
        EW_16: begin
          byte_amount[k] = {2'd0, b_i[16*(k/2)+:4]};
          byte_sign[k]   = a_i[16*(k/2)+15];
        end
        EW_32: begin
          byte_amount[k] = {1'd0, b_i[32*(k/4)+:5]};
          byte_sign[k]   = a_i[32*(k/4)+31];
        end
        default: begin
          byte_amount[k] = b_i[5:0];
          byte_sign[k]   = a_i[63];
        end
      endcase
    end
    for (int k = 0; k < 8; k++) begin
      lane_amount[k] = shift_left ? byte_amount[7-k] : byte_amount[k];
      fill[8*k+:8]   = {8{shift_arith && byte_sign[k]}};
    end
  end

  // Bits that stay inside their element at each stage
  always_comb begin
    for (int t = 0; t < STAGES; t++) begin
      for (int i = 0; i < 64; i++) begin
        case (width_i)
          EW_8:    stage_keep[t][i] = (i % 8) + (1 << t) < 8;
          EW_16:   stage_keep[t][i] = (i % 16) + (1 << t) < 16;
          EW_32:   stage_keep[t][i] = (i % 32) + (1 << t) < 32;
          default: stage_keep[t][i] = i + (1 << t) < 64;
        endcase
      end
    end
  end

  always_comb begin
    shift_word[0] = shift_left ? reverse64(a_i) : a_i;
    for (int t = 0; t < STAGES; t++) begin
      for (int i = 0; i < 64; i++) begin
        logic moved;
        moved = (i + (1 << t) < 64) ? shift_word[t][(i+(1<<t))%64] : 1'b0;
        if (lane_amount[i/8][t]) begin
          shift_word[t+1][i] = stage_keep[t][i] ? moved : fill[i];
        end else begin
          shift_word[t+1][i] = shift_word[t][i];
        end
      end
    end
  end

  assign shifted_o = shift_left ? reverse64(shift_word[STAGES]) : shift_word[STAGES];

  // Bits shifted out, for rounding
  always_comb begin
    round_half_o   = '0;
    round_sticky_o = '0;
    case (width_i)
      EW_8: begin
        for (int e = 0; e < 8; e++) begin
          for (int t = 0; t < 3; t++) begin
            if (byte_amount[e][t]) begin
              round_sticky_o[e] = round_sticky_o[e] || round_half_o[e] ||
                  ((t > 0) && |(shift_word[t][8*e+:8] & ((8'd1 << ((1 << t) - 1)) - 8'd1)));
              round_half_o[e] = shift_word[t][8*e+(1<<t)-1];
            end
          end
        end
      end
      EW_16: begin
        for (int e = 0; e < 4; e++) begin
          for (int t = 0; t < 4; t++) begin
            if (byte_amount[2*e][t]) begin
              round_sticky_o[e] = round_sticky_o[e] || round_half_o[e] ||
                  ((t > 0) && |(shift_word[t][16*e+:16] & ((16'd1 << ((1 << t) - 1)) - 16'd1)));
              round_half_o[e] = shift_word[t][16*e+(1<<t)-1];
            end
          end
        end
      end
      EW_32: begin
        for (int e = 0; e < 2; e++) begin
          for (int t = 0; t < 5; t++) begin
            if (byte_amount[4*e][t]) begin
              round_sticky_o[e] = round_sticky_o[e] || round_half_o[e] ||
                  ((t > 0) && |(shift_word[t][32*e+:32] & ((32'd1 << ((1 << t) - 1)) - 32'd1)));
              round_half_o[e] = shift_word[t][32*e+(1<<t)-1];
            end
          end
        end
      end
      default: begin
        for (int t = 0; t < 6; t++) begin
          if (byte_amount[0][t]) begin
            round_sticky_o[0] = round_sticky_o[0] || round_half_o[0] ||
                ((t > 0) && |(shift_word[t] & ((64'd1 << ((1 << t) - 1)) - 64'd1)));
            round_half_o[0] = shift_word[t][(1<<t)-1];
          end
        end
      end
    endcase
  end

  // ==========================================================================
  // Integer extension
  // ==========================================================================
  // The source part holds 64 / f bits, whose elements are widened by f
  logic [63:0] part;
  logic [63:0] extended;
  logic        ext_sign;

  assign ext_sign = op_i == LOP_SEXT;

  always_comb begin
    case (a_w_i)
      OW_EXT2: part = a_part_i[0] ? {32'd0, a_raw_i[63:32]} : {32'd0, a_raw_i[31:0]};
      OW_EXT4: part = {48'd0, a_raw_i[16*a_part_i[1:0]+:16]};
      default: part = {56'd0, a_raw_i[8*a_part_i+:8]};
    endcase
    extended = '0;
    case ({
      width_i, a_w_i
    })
      {
        EW_16, OW_EXT2
      } : begin
        for (int j = 0; j < 4; j++) begin
          extended[16*j+:16] = {{8{ext_sign && part[8*j+7]}}, part[8*j+:8]};
        end
      end
      {
        EW_32, OW_EXT2
      } : begin
        for (int j = 0; j < 2; j++) begin
          extended[32*j+:32] = {{16{ext_sign && part[16*j+15]}}, part[16*j+:16]};
        end
      end
      {
        EW_32, OW_EXT4
      } : begin
        for (int j = 0; j < 2; j++) begin
          extended[32*j+:32] = {{24{ext_sign && part[8*j+7]}}, part[8*j+:8]};
        end
      end
      {EW_64, OW_EXT2} : extended = {{32{ext_sign && part[31]}}, part[31:0]};
      {EW_64, OW_EXT4} : extended = {{48{ext_sign && part[15]}}, part[15:0]};
      {EW_64, OW_EXT8} : extended = {{56{ext_sign && part[7]}}, part[7:0]};
      default:           extended = '0;
    endcase
  end

  // ==========================================================================
  // Element index
  // ==========================================================================
  logic [63:0] index;

  always_comb begin
    index = '0;
    for (int j = 0; j < 8; j++) begin
      logic [63:0] value;
      value = 64'(index_i) + 64'(4 * j);
      case (width_i)
        EW_8:    index[8*j+:8] = value[7:0];
        EW_16:   if (j < 4) index[16*j+:16] = value[15:0];
        EW_32:   if (j < 2) index[32*j+:32] = value[31:0];
        default: if (j == 0) index = value;
      endcase
    end
  end

  // ==========================================================================
  // Result select
  // ==========================================================================
  logic [63:0] take_b;
  logic [63:0] merge_b;

  assign merge_b = spread(vm_i ? 8'hff : v0_i, width_i);

  always_comb begin
    case (op_i)
      LOP_MINU: take_b = ~spread(less_u, width_i);
      LOP_MIN:  take_b = ~spread(less_s, width_i);
      LOP_MAXU: take_b = spread(less_u, width_i);
      default:  take_b = spread(less_s, width_i);
    endcase
  end

  always_comb begin
    result_o = sum;
    flag_o   = '0;
    case (op_i)
      LOP_MINU, LOP_MIN, LOP_MAXU, LOP_MAX: result_o = (b_i & take_b) | (a_i & ~take_b);
      LOP_AND, LOP_MAND: result_o = a_i & b_i;
      LOP_OR, LOP_MOR: result_o = a_i | b_i;
      LOP_XOR, LOP_MXOR: result_o = a_i ^ b_i;
      LOP_MNAND: result_o = ~(a_i & b_i);
      LOP_MANDN: result_o = a_i & ~b_i;
      LOP_MNOR: result_o = ~(a_i | b_i);
      LOP_MORN: result_o = a_i | ~b_i;
      LOP_MXNOR: result_o = ~(a_i ^ b_i);
      LOP_SLL, LOP_SRL, LOP_SRA, LOP_NSRL, LOP_NSRA: result_o = shifted_o;
      LOP_MERGE: result_o = (b_i & merge_b) | (a_i & ~merge_b);
      LOP_MVB: result_o = b_i;
      LOP_ZEXT, LOP_SEXT: result_o = extended;
      LOP_VID: result_o = index;
      LOP_MADC: flag_o = carry_out;
      LOP_MSBC: flag_o = ~carry_out;
      LOP_MSEQ: flag_o = equal;
      LOP_MSNE: flag_o = ~equal;
      LOP_MSLTU: flag_o = less_u;
      LOP_MSLT: flag_o = less_s;
      LOP_MSLEU: flag_o = less_u | equal;
      LOP_MSLE: flag_o = less_s | equal;
      LOP_MSGTU: flag_o = ~(less_u | equal);
      LOP_MSGT: flag_o = ~(less_s | equal);
      default: result_o = sum;
    endcase
  end

endmodule
