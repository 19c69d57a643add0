// ============================================================================
// jv_vxlane_pkg.sv : Cross-lane command classes, decode and element helpers
// ============================================================================

package jv_vxlane_pkg;

  import jv_vec_pkg::*;

  // ==========================================================================
  // Command classes
  // ==========================================================================
  typedef enum logic [2:0] {
    CL_PERMUTE  = 3'd0,
    CL_REDUCE   = 3'd1,
    CL_MASKSCAN = 3'd2,
    CL_MASKOUT  = 3'd3,
    CL_SCALAR   = 3'd4,
    CL_SLIDE    = 3'd5
  } xl_class_e;

  // Class, operand widths and the registers loaded before the element loop:
  // a_regs of vs2, b_regs of vs1 and, with d_load, the old destination
  typedef struct packed {
    xl_class_e  cls;
    ew_e        a_w;
    ew_e        b_w;
    ew_e        d_w;
    logic [3:0] a_regs;
    logic [3:0] b_regs;
    logic       d_load;
    ew_e        d_load_w;
  } xl_decode_t;

  function automatic ew_e wider(ew_e w);
    case (w)
      EW_8:    return EW_16;
      EW_16:   return EW_32;
      default: return EW_64;
    endcase
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================
  function automatic xl_decode_t xl_decode(xop_e op, ew_e sew, ew_e from_w);
    xl_decode_t d;
    d.cls    = CL_PERMUTE;
    d.a_w    = sew;
    d.b_w    = sew;
    d.d_w    = sew;
    d.a_regs = '0;
    d.b_regs = '0;
    d.d_load = 1'b0;

    unique case (op)
      XOP_SLIDEUP, XOP_SLIDEDOWN, XOP_SLIDE1UP, XOP_SLIDE1DOWN: begin
        d.cls = CL_SLIDE;
      end
      XOP_RGATHER, XOP_RGATHERX: begin
        d.cls = CL_PERMUTE;
      end
      XOP_RGATHER16: begin
        d.b_w = EW_16;
      end
      XOP_COMPRESS: begin
        d.b_w    = EW_1;
        d.b_regs = 4'd1;
      end
      XOP_REDSUM, XOP_REDAND, XOP_REDOR, XOP_REDXOR, XOP_REDMINU, XOP_REDMIN, XOP_REDMAXU,
      XOP_REDMAX: begin
        d.cls    = CL_REDUCE;
        d.b_regs = 4'd1;
        d.d_load = 1'b1;
      end
      XOP_WREDSUMU, XOP_WREDSUM: begin
        d.cls    = CL_REDUCE;
        d.b_w    = wider(sew);
        d.d_w    = wider(sew);
        d.b_regs = 4'd1;
        d.d_load = 1'b1;
      end
      XOP_MV_XS: begin
        d.cls    = CL_SCALAR;
        d.a_regs = 4'd1;
      end
      XOP_MV_SX: begin
        d.cls    = CL_SCALAR;
        d.d_load = 1'b1;
      end
      XOP_CPOP, XOP_FIRST, XOP_IOTA: begin
        d.cls    = CL_MASKSCAN;
        d.a_w    = EW_1;
        d.a_regs = 4'd1;
      end
      XOP_MSBF, XOP_MSIF, XOP_MSOF: begin
        d.cls    = CL_MASKOUT;
        d.a_w    = EW_1;
        d.d_w    = EW_1;
        d.a_regs = 4'd1;
        d.d_load = 1'b1;
      end
      XOP_MVNR: begin
        d.cls = CL_SLIDE;
        d.a_w = from_w;
        d.d_w = from_w;
      end
      XOP_RELAYOUT: begin
        d.cls = CL_SLIDE;
        d.a_w = from_w;
      end
      default: begin
        d.cls = CL_PERMUTE;
      end
    endcase

    // Element 0 writers rewrite the whole destination, so the old value is
    // read in the layout the register holds now (from_w) and written back
    // at d_w
    d.d_load_w = (d.cls == CL_MASKOUT) ? d.d_w : from_w;
    return d;
  endfunction

  // ==========================================================================
  // Element helpers
  // ==========================================================================
  function automatic logic [63:0] sign_extend(logic [63:0] value, ew_e w);
    case (w)
      EW_8:    return {{56{value[7]}}, value[7:0]};
      EW_16:   return {{48{value[15]}}, value[15:0]};
      EW_32:   return {{32{value[31]}}, value[31:0]};
      default: return value;
    endcase
  endfunction

  function automatic logic [63:0] truncate(logic [63:0] value, ew_e w);
    case (w)
      EW_8:    return {56'd0, value[7:0]};
      EW_16:   return {48'd0, value[15:0]};
      EW_32:   return {32'd0, value[31:0]};
      default: return value;
    endcase
  endfunction

  // Element e of a register in lane order, at width w, as an index: its
  // low VL_W bits, and above them whether any higher bit is set
  function automatic logic [VL_W:0] lane_index(logic [VLEN-1:0] data, logic [4:0] e, ew_e w);
    logic [63:0] word;
    logic [ 7:0] elem8;
    logic [15:0] elem16;
    logic [31:0] elem32;
    word   = data[{e[1:0], 6'd0}+:64];
    elem8  = word[8*e[4:2]+:8];
    elem16 = word[16*e[3:2]+:16];
    elem32 = word[32*e[2]+:32];
    case (w)
      EW_8:    return (VL_W + 1)'(elem8);
      EW_16:   return {|elem16[15:VL_W], elem16[VL_W-1:0]};
      EW_32:   return {|elem32[31:VL_W], elem32[VL_W-1:0]};
      default: return {|word[63:VL_W], word[VL_W-1:0]};
    endcase
  endfunction

endpackage
