// ============================================================================
// jv_vlane_pkg.sv : Vector lane types and SIMD helpers
// ============================================================================

package jv_vlane_pkg;

  import jv_vec_pkg::*;

  // ==========================================================================
  // Execution units
  // ==========================================================================
  typedef enum logic [1:0] {
    UNIT_ALU = 2'd0,
    UNIT_FXP = 2'd1,
    UNIT_MAC = 2'd2,
    UNIT_DIV = 2'd3
  } unit_e;

  // Placement of a result in the destination word
  typedef enum logic [1:0] {
    FMT_WORD   = 2'd0,
    FMT_NARROW = 2'd1,
    FMT_MASK   = 2'd2
  } fmt_e;

  function automatic unit_e op_unit(lop_e op);
    logic [6:0] code;
    code = 7'(op);
    if (code inside {[7'd48 : 7'd58]} || op == LOP_SMUL) begin
      return UNIT_MAC;
    end
    if (code inside {[7'd60 : 7'd63]}) begin
      return UNIT_DIV;
    end
    if (code inside {[7'd64 : 7'd76]}) begin
      return UNIT_FXP;
    end
    return UNIT_ALU;
  endfunction

  function automatic logic op_narrows(lop_e op);
    return op inside {LOP_NSRL, LOP_NSRA, LOP_NCLIPU, LOP_NCLIP};
  endfunction

  function automatic logic op_mask_logic(lop_e op);
    return 7'(op) inside {[7'd36 : 7'd43]};
  endfunction

  // Element width one step wider, EW_64 saturates
  function automatic ew_e ew_wider(ew_e w);
    case (w)
      EW_8:    return EW_16;
      EW_16:   return EW_32;
      default: return EW_64;
    endcase
  endfunction

  // ==========================================================================
  // Word helpers
  // ==========================================================================
  // Replicate the low element of value across a word of width w
  function automatic logic [63:0] replicate(logic [63:0] value, ew_e w);
    case (w)
      EW_8:    return {8{value[7:0]}};
      EW_16:   return {4{value[15:0]}};
      EW_32:   return {2{value[31:0]}};
      default: return value;
    endcase
  endfunction

  // Extend the elements of one half word from width w to width 2w
  function automatic logic [63:0] widen_half(logic [31:0] half, ew_e w, logic sign);
    logic [63:0] word;
    word = '0;
    case (w)
      EW_8: begin
        for (int j = 0; j < 4; j++) begin
          word[16*j+:16] = {{8{sign && half[8*j+7]}}, half[8*j+:8]};
        end
      end
      EW_16: begin
        for (int j = 0; j < 2; j++) begin
          word[32*j+:32] = {{16{sign && half[16*j+15]}}, half[16*j+:16]};
        end
      end
      default: word = {{32{sign && half[31]}}, half};
    endcase
    return word;
  endfunction

  // Keep the low half of every 2w element, packed into 32 bits
  function automatic logic [31:0] pack_half(logic [63:0] word, ew_e w);
    logic [31:0] half;
    half = '0;
    case (w)
      EW_8: begin
        for (int j = 0; j < 4; j++) begin
          half[8*j+:8] = word[16*j+:8];
        end
      end
      EW_16: begin
        for (int j = 0; j < 2; j++) begin
          half[16*j+:16] = word[32*j+:16];
        end
      end
      default: half = word[31:0];
    endcase
    return half;
  endfunction

  // Spread one flag per element of width w over the element's bits
  function automatic logic [63:0] spread(logic [7:0] flag, ew_e w);
    logic [63:0] bits;
    for (int i = 0; i < 64; i++) begin
      case (w)
        EW_8:    bits[i] = flag[i/8];
        EW_16:   bits[i] = flag[i/16];
        EW_32:   bits[i] = flag[i/32];
        default: bits[i] = flag[0];
      endcase
    end
    return bits;
  endfunction

  // Move per-element flags of width 2w to the elements of a narrowed half
  function automatic logic [7:0] narrow_flags(logic [3:0] flag, ew_e w, logic half);
    logic [7:0] moved;
    moved = '0;
    case (w)
      EW_8:    moved = half ? {flag[3:0], 4'h0} : {4'h0, flag[3:0]};
      EW_16:   moved = half ? {4'h0, flag[1:0], 2'b00} : {6'h0, flag[1:0]};
      default: moved = half ? {6'h0, flag[0], 1'b0} : {7'h0, flag[0]};
    endcase
    return moved;
  endfunction

  // ==========================================================================
  // Partitioned adder
  // ==========================================================================
  // One 73-bit add serves every element width. A gap bit sits below each
  // byte: 1 and 0 carry across it, two equal bits stop the carry and inject
  // the next element's carry-in. Returns the carry-outs above the sum.
  // Element bounds come from a case on the width with constant loops, because
  // an index divided by a variable byte count elaborates into dividers.
  function automatic logic [71:0] simd_add(logic [63:0] x, logic [63:0] y, logic [7:0] carry_in,
                                           ew_e w);
    logic [ 7:0] last_byte;
    logic [ 7:0] byte_carry_in;
    logic [73:0] x_gap;
    logic [73:0] y_gap;
    logic [73:0] total;
    logic [63:0] sum;
    logic [ 7:0] byte_carry_out;
    logic [ 7:0] carry_out;

    // Element bounds
    case (w)
      EW_8: begin
        last_byte     = 8'hff;
        byte_carry_in = carry_in;
      end
      EW_16: begin
        last_byte = 8'haa;
        for (int i = 0; i < 8; i++) begin
          byte_carry_in[i] = carry_in[i/2];
        end
      end
      EW_32: begin
        last_byte = 8'h88;
        for (int i = 0; i < 8; i++) begin
          byte_carry_in[i] = carry_in[i/4];
        end
      end
      default: begin
        last_byte     = 8'h80;
        byte_carry_in = {8{carry_in[0]}};
      end
    endcase

    // Gapped add
    x_gap    = '0;
    y_gap    = '0;
    x_gap[0] = byte_carry_in[0];
    y_gap[0] = byte_carry_in[0];
    for (int i = 0; i < 8; i++) begin
      x_gap[1+9*i+:8] = x[8*i+:8];
      y_gap[1+9*i+:8] = y[8*i+:8];
      if (i < 7) begin
        x_gap[9+9*i] = last_byte[i] ? byte_carry_in[i+1] : 1'b1;
        y_gap[9+9*i] = last_byte[i] ? byte_carry_in[i+1] : 1'b0;
      end
    end
    total = x_gap + y_gap;
    for (int i = 0; i < 8; i++) begin
      sum[8*i+:8]       = total[1+9*i+:8];
      byte_carry_out[i] = total[9+9*i];
    end

    // Carry-outs
    carry_out = '0;
    case (w)
      EW_8: carry_out = byte_carry_out;
      EW_16: begin
        for (int j = 0; j < 4; j++) begin
          carry_out[j] = byte_carry_out[2*j+1];
        end
      end
      EW_32: begin
        for (int j = 0; j < 2; j++) begin
          carry_out[j] = byte_carry_out[4*j+3];
        end
      end
      default: carry_out[0] = byte_carry_out[7];
    endcase
    return {carry_out, sum};
  endfunction

  // ==========================================================================
  // Fixed-point rounding
  // ==========================================================================
  // Increment under vxrm (rnu, rne, rdn, rod) from the last bit shifted out,
  // the OR of the bits below it and the lowest bit kept
  function automatic logic round_increment(logic [1:0] vxrm, logic half, logic sticky, logic kept);
    case (vxrm)
      2'd0:    return half;
      2'd1:    return half && (sticky || kept);
      2'd2:    return 1'b0;
      default: return !kept && (half || sticky);
    endcase
  endfunction

  // Increment for value >> shift under vxrm
  function automatic logic round_bit(logic [1:0] vxrm, logic [63:0] value, logic [5:0] shift);
    logic [63:0] below;
    if (shift == '0) begin
      return 1'b0;
    end
    below = (64'd1 << (shift - 6'd1)) - 64'd1;
    return round_increment(vxrm, value[shift-6'd1], |(value & below), value[shift]);
  endfunction

endpackage
