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
    output logic [ 7:0] flag_o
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
                            LOP_MSLEU, LOP_MSLE, LOP_MSGTU, LOP_MSGT};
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

  // Per element relations of a and b
  logic [7:0] equal;
  logic [7:0] less_u;
  logic [7:0] less_s;

  always_comb begin
    int unsigned bits;
    case (width_i)
      EW_8:    bits = 8;
      EW_16:   bits = 16;
      EW_32:   bits = 32;
      default: bits = 64;
    endcase
    equal  = '0;
    less_u = '0;
    less_s = '0;
    for (int j = 0; j < 8; j++) begin
      logic [ 5:0] top;
      logic [63:0] diff;
      top  = 6'(bits * (j + 1) - 1);
      diff = ((a_i ^ b_i) >> (bits * j)) & ((64'd1 << bits) - 64'd1);
      if (j < 64 / bits) begin
        equal[j]  = diff == '0;
        less_u[j] = !carry_out[j];
        less_s[j] = (a_i[top] != b_i[top]) ? a_i[top] : sum[top];
      end
    end
  end

  // ==========================================================================
  // Shifts
  // ==========================================================================
  logic [63:0] shifted;

  always_comb begin
    shifted = '0;
    case (width_i)
      EW_8: begin
        for (int j = 0; j < 8; j++) begin
          shifted[8*j+:8] = shift_element8(a_i[8*j+:8], b_i[8*j+:3]);
        end
      end
      EW_16: begin
        for (int j = 0; j < 4; j++) begin
          shifted[16*j+:16] = shift_element16(a_i[16*j+:16], b_i[16*j+:4]);
        end
      end
      EW_32: begin
        for (int j = 0; j < 2; j++) begin
          shifted[32*j+:32] = shift_element32(a_i[32*j+:32], b_i[32*j+:5]);
        end
      end
      default: shifted = shift_element64(a_i, b_i[5:0]);
    endcase
  end

  function automatic logic [7:0] shift_element8(logic [7:0] value, logic [2:0] amount);
    case (op_i)
      LOP_SLL:           return value << amount;
      LOP_SRA, LOP_NSRA: return 8'($signed(value) >>> amount);
      default:           return value >> amount;
    endcase
  endfunction

  function automatic logic [15:0] shift_element16(logic [15:0] value, logic [3:0] amount);
    case (op_i)
      LOP_SLL:           return value << amount;
      LOP_SRA, LOP_NSRA: return 16'($signed(value) >>> amount);
      default:           return value >> amount;
    endcase
  endfunction

  function automatic logic [31:0] shift_element32(logic [31:0] value, logic [4:0] amount);
    case (op_i)
      LOP_SLL:           return value << amount;
      LOP_SRA, LOP_NSRA: return 32'($signed(value) >>> amount);
      default:           return value >> amount;
    endcase
  endfunction

  function automatic logic [63:0] shift_element64(logic [63:0] value, logic [5:0] amount);
    case (op_i)
      LOP_SLL:           return value << amount;
      LOP_SRA, LOP_NSRA: return 64'($signed(value) >>> amount);
      default:           return value >> amount;
    endcase
  endfunction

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
      LOP_SLL, LOP_SRL, LOP_SRA, LOP_NSRL, LOP_NSRA: result_o = shifted;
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
