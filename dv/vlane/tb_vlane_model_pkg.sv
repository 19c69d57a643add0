// ============================================================================
// tb_vlane_model_pkg.sv : Element model of fixed-point and MAC operations
// ============================================================================

package tb_vlane_model_pkg;

  import jv_vec_pkg::*;

  // Result of one element and its saturation flag
  typedef struct {
    logic [63:0] value;
    bit          sat;
  } elem_t;

  localparam logic [1:0] RNU = 2'd0;
  localparam logic [1:0] RNE = 2'd1;
  localparam logic [1:0] RDN = 2'd2;
  localparam logic [1:0] ROD = 2'd3;

  function automatic int unsigned width_of(ew_e ew);
    case (ew)
      EW_8:    return 8;
      EW_16:   return 16;
      EW_32:   return 32;
      EW_64:   return 64;
      default: return 1;
    endcase
  endfunction

  function automatic ew_e double_of(ew_e ew);
    case (ew)
      EW_8:    return EW_16;
      EW_16:   return EW_32;
      default: return EW_64;
    endcase
  endfunction

  // ==========================================================================
  // Element arithmetic at an accumulator width of W bits
  // ==========================================================================
  // Every intermediate value up to SEW 32 fits in 64 bits, so those widths
  // run on native words and only SEW 64 pays for 128-bit arithmetic.
  virtual class elem_math #(
      int unsigned W = 128
  );

    typedef logic [W-1:0] acc_t;

    // ========================================================================
    // Width helpers
    // ========================================================================
    static function acc_t mask_of(int unsigned bits);
      return (bits >= W) ? '1 : ((acc_t'(1) << bits) - 1);
    endfunction

    static function acc_t zext(logic [63:0] value, int unsigned bits);
      return acc_t'(value) & mask_of(bits);
    endfunction

    static function acc_t sext(logic [63:0] value, int unsigned bits);
      acc_t v;
      v = zext(value, bits);
      if (v[bits-1]) v = v | ~mask_of(bits);
      return v;
    endfunction

    static function logic [63:0] trunc(acc_t value, int unsigned bits);
      return 64'(value & mask_of(bits));
    endfunction

    // ========================================================================
    // Rounding
    // ========================================================================
    // Increment for a right shift of v by d under vxrm, from the rounding
    // table of the vector specification. v is taken as W bits.
    static function bit round_increment(acc_t v, int unsigned d, logic [1:0] vxrm);
      bit below;
      if (d == 0) return 1'b0;
      below = (d >= 2) ? ((v & mask_of(d - 1)) != 0) : 1'b0;
      case (vxrm)
        RNU:     return v[d-1];
        RNE:     return v[d-1] && (below || v[d]);
        RDN:     return 1'b0;
        default: return !v[d] && ((v & mask_of(d)) != 0);
      endcase
    endfunction

    static function acc_t roundoff_unsigned(acc_t v, int unsigned d, logic [1:0] vxrm);
      return (v >> d) + acc_t'(round_increment(v, d, vxrm));
    endfunction

    static function acc_t roundoff_signed(acc_t v, int unsigned d, logic [1:0] vxrm);
      return acc_t'($signed(v) >>> d) + acc_t'(round_increment(v, d, vxrm));
    endfunction

    // ========================================================================
    // Saturation
    // ========================================================================
    static function elem_t clip_unsigned(acc_t v, int unsigned bits);
      elem_t r;
      if (v > mask_of(bits)) begin
        r.value = trunc(mask_of(bits), bits);
        r.sat   = 1'b1;
      end else begin
        r.value = trunc(v, bits);
        r.sat   = 1'b0;
      end
      return r;
    endfunction

    // v is a signed W-bit value
    static function elem_t clip_signed(acc_t v, int unsigned bits);
      elem_t r;
      acc_t max_value, min_value;
      max_value = mask_of(bits - 1);
      min_value = ~mask_of(bits - 1);
      if ($signed(v) > $signed(max_value)) begin
        r.value = trunc(max_value, bits);
        r.sat   = 1'b1;
      end else if ($signed(v) < $signed(min_value)) begin
        r.value = trunc(min_value, bits);
        r.sat   = 1'b1;
      end else begin
        r.value = trunc(v, bits);
        r.sat   = 1'b0;
      end
      return r;
    endfunction

    // ========================================================================
    // Operations at SEW
    // ========================================================================
    // a is vs2, b is vs1 or the scalar, c the old destination. For NCLIP and
    // NCLIPU, a is the 2*SEW source.
    static function elem_t compute(lop_e op, ew_e sew, logic [63:0] a, logic [63:0] b,
                                   logic [63:0] c, logic [1:0] vxrm);
      elem_t r;
      int unsigned s;
      acc_t ua, ub, sa, sb, sc;
      s     = width_of(sew);
      ua    = zext(a, s);
      ub    = zext(b, s);
      sa    = sext(a, s);
      sb    = sext(b, s);
      sc    = sext(c, s);
      r.sat = 1'b0;
      case (op)
        LOP_SADDU: r = clip_unsigned(ua + ub, s);
        LOP_SADD: r = clip_signed(sa + sb, s);
        LOP_SSUBU: begin
          if (ua < ub) begin
            r.value = '0;
            r.sat   = 1'b1;
          end else begin
            r.value = trunc(ua - ub, s);
          end
        end
        LOP_SSUB: r = clip_signed(sa - sb, s);
        LOP_AADDU: r.value = trunc(roundoff_unsigned(ua + ub, 1, vxrm), s);
        LOP_AADD: r.value = trunc(roundoff_signed(sa + sb, 1, vxrm), s);
        // The difference wraps in s + 1 bits before the shift
        LOP_ASUBU: r.value = trunc(roundoff_unsigned((ua - ub) & mask_of(s + 1), 1, vxrm), s);
        LOP_ASUB: r.value = trunc(roundoff_signed(sa - sb, 1, vxrm), s);
        LOP_SMUL: r = clip_signed(roundoff_signed(sa * sb, s - 1, vxrm), s);
        LOP_SSRL: r.value = trunc(roundoff_unsigned(ua, int'(b) & (s - 1), vxrm), s);
        LOP_SSRA: r.value = trunc(roundoff_signed(sa, int'(b) & (s - 1), vxrm), s);
        LOP_NCLIPU:
        r = clip_unsigned(roundoff_unsigned(zext(a, 2 * s), int'(b) & (2 * s - 1), vxrm), s);
        LOP_NCLIP: r = clip_signed(roundoff_signed(sext(a, 2 * s), int'(b) & (2 * s - 1), vxrm), s);
        LOP_MUL: r.value = trunc(ua * ub, s);
        LOP_MULH: r.value = trunc((sa * sb) >> s, s);
        LOP_MULHU: r.value = trunc((ua * ub) >> s, s);
        LOP_MULHSU: r.value = trunc((sa * ub) >> s, s);
        LOP_MACC: r.value = trunc(sa * sb + sc, s);
        LOP_NMSAC: r.value = trunc(sc - sa * sb, s);
        LOP_MADD: r.value = trunc(sc * sb + sa, s);
        LOP_NMSUB: r.value = trunc(sa - sc * sb, s);
        default: r.value = 'x;
      endcase
      return r;
    endfunction

    // Widening multiply-add: a and b at SEW, c and the result at 2*SEW.
    // LOP_MACC is the signed form (vwmacc), WMACCSU has b signed and a unsigned,
    // WMACCUS has a signed and b unsigned.
    static function logic [63:0] compute_wide(lop_e op, ew_e sew, logic [63:0] a, logic [63:0] b,
                                              logic [63:0] c);
      int unsigned s;
      acc_t product;
      s = width_of(sew);
      case (op)
        LOP_MACC:    product = sext(a, s) * sext(b, s);
        LOP_WMACCSU: product = zext(a, s) * sext(b, s);
        LOP_WMACCUS: product = sext(a, s) * zext(b, s);
        default:     product = 'x;
      endcase
      return trunc(product + zext(c, 2 * s), 2 * s);
    endfunction

  endclass

  // ==========================================================================
  // Model entry points
  // ==========================================================================
  function automatic elem_t compute(lop_e op, ew_e sew, logic [63:0] a, logic [63:0] b,
                                    logic [63:0] c, logic [1:0] vxrm);
    if (width_of(sew) <= 32) return elem_math#(64)::compute(op, sew, a, b, c, vxrm);
    return elem_math#(128)::compute(op, sew, a, b, c, vxrm);
  endfunction

  function automatic logic [63:0] compute_wide(lop_e op, ew_e sew, logic [63:0] a, logic [63:0] b,
                                               logic [63:0] c);
    if (width_of(sew) <= 32) return elem_math#(64)::compute_wide(op, sew, a, b, c);
    return elem_math#(128)::compute_wide(op, sew, a, b, c);
  endfunction

endpackage
