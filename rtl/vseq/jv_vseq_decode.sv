// ============================================================================
// jv_vseq_decode.sv : Vector instruction word to sequencer entry
// ============================================================================

module jv_vseq_decode
  import jv_vec_pkg::*;
  import jv_vseq_pkg::*;
(
    input logic [    31:0] instr_i,
    input logic [     4:0] vtype_i,
    input logic [VL_W-1:0] vl_i,
    input logic [VL_W-1:0] vstart_i,
    input logic [     1:0] vxrm_i,
    input logic [    63:0] rs1_i,
    input logic [    63:0] rs2_i,
    input logic            range_ok_i,

    output vinstr_t instr_o
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_LOAD = 7'b0000111;
  localparam logic [6:0] OPC_STORE = 7'b0100111;

  localparam logic [2:0] F3_IVV = 3'b000;
  localparam logic [2:0] F3_MVV = 3'b010;
  localparam logic [2:0] F3_IVI = 3'b011;
  localparam logic [2:0] F3_IVX = 3'b100;
  localparam logic [2:0] F3_MVX = 3'b110;

  localparam int signed VLEN_LG = 8;

  // ==========================================================================
  // Fields
  // ==========================================================================
  logic      [     6:0] opcode;
  logic      [     2:0] funct3;
  logic      [     5:0] funct6;
  logic                 vm_bit;
  logic      [     4:0] vs1;
  logic      [     4:0] vs2;
  logic      [     4:0] vd;
  logic      [     2:0] nf;
  logic      [     1:0] mop;
  logic      [     4:0] lumop;
  logic      [     1:0] vsew;
  int signed            lg_lmul;
  logic      [VL_W-1:0] vl;
  logic      [VL_W-1:0] vstart;
  logic      [VL_W-1:0] vlmax;
  logic      [    63:0] simm;
  logic      [    63:0] uimm;
  logic                 no_elems;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct6 = instr_i[31:26];
  assign vm_bit = instr_i[25];
  assign vs2    = instr_i[24:20];
  assign vs1    = instr_i[19:15];
  assign vd     = instr_i[11:7];
  assign nf     = instr_i[31:29];
  assign mop    = instr_i[27:26];
  assign lumop  = instr_i[24:20];
  assign vsew   = vtype_i[4:3];
  assign simm   = {{59{instr_i[19]}}, instr_i[19:15]};
  assign uimm   = {59'd0, instr_i[19:15]};

  assign vl     = vl_i;
  assign vstart = vstart_i;

  always_comb begin
    unique case (vtype_i[2:0])
      3'b001:  lg_lmul = 1;
      3'b010:  lg_lmul = 2;
      3'b011:  lg_lmul = 3;
      3'b101:  lg_lmul = -3;
      3'b110:  lg_lmul = -2;
      3'b111:  lg_lmul = -1;
      default: lg_lmul = 0;
    endcase
  end

  assign vlmax    = elems(lg_lmul, int'(vsew));
  assign no_elems = (vl == '0) || (vstart >= vl);

  // ==========================================================================
  // Group helpers
  // ==========================================================================
  // Elements of a group of EMUL 2^lg at width 2^(3 + w_lg) bits
  function automatic logic [VL_W-1:0] elems(int signed lg, int signed w_lg);
    int signed e;
    e = VLEN_LG - 3 - w_lg + lg;
    if (e < 0) return '0;
    return VL_W'(1 << e);
  endfunction

  function automatic logic [CNT_W-1:0] regs_of(int signed lg);
    if (lg <= 0) return CNT_W'(1);
    if (lg >= 3) return CNT_W'(8);
    return CNT_W'(1 << lg);
  endfunction

  function automatic int signed lg_regs(int signed lg);
    if (lg <= 0) return 0;
    if (lg >= 3) return 3;
    return lg;
  endfunction

  function automatic ew_e ew_of(int signed w_lg);
    unique case (w_lg)
      0:       return EW_8;
      1:       return EW_16;
      2:       return EW_32;
      default: return EW_64;
    endcase
  endfunction

  function automatic vgroup_t group(logic [4:0] base, int signed lg, ew_e lay);
    vgroup_t g;
    g.used = 1'b1;
    g.base = base;
    g.regs = regs_of(lg);
    g.lay  = lay;
    return g;
  endfunction

  function automatic vgroup_t mask_group(logic [4:0] base);
    vgroup_t g;
    g.used = 1'b1;
    g.base = base;
    g.regs = CNT_W'(1);
    g.lay  = EW_1;
    return g;
  endfunction

  function automatic logic [1:0] shift_of(int signed lg_uops, int signed lg_group);
    int signed s;
    s = lg_uops - lg_regs(lg_group);
    if (s < 0) return 2'd0;
    return 2'(s);
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================
  vinstr_t   d;
  ew_e       sew;
  ew_e       wsew;
  int signed lg_w;
  int signed lg_ext;
  int signed eew_lg;
  int signed lg_data;
  int signed lg_index;
  logic      full_elems;
  logic      is_ivx;
  logic      is_ivi;
  logic      is_mvx;
  logic      widening;
  logic      narrowing;
  logic      mask_dest;

  assign sew  = ew_of(int'(vsew));
  assign wsew = ew_of(int'(vsew) + 1);

  always_comb begin
    d          = '0;
    d.cls      = CL_ARITH;
    d.known    = 1'b0;
    d.op       = LOP_ADD;
    d.sew      = sew;
    d.a_w      = OW_SEW;
    d.d_w      = OW_SEW;
    d.act_w    = sew;
    d.vm       = vm_bit;
    d.v0_rd    = !vm_bit;
    d.vxrm     = vxrm_i;
    d.vl       = vl;
    d.vstart   = vstart;
    d.vlmax    = vlmax;
    d.scalar   = rs1_i;
    d.stride   = rs2_i;
    d.range_ok = range_ok_i;
    d.xop      = XOP_SLIDEUP;
    d.xregs    = regs_of(lg_lmul);
    d.mode     = VM_UNIT;
    d.eew      = sew;
    d.lg_uops  = 2'(lg_regs(lg_lmul));
    d.chain_wr = 1'b1;

    is_ivx     = (funct3 == F3_IVX);
    is_ivi     = (funct3 == F3_IVI);
    is_mvx     = (funct3 == F3_MVX);
    widening   = 1'b0;
    narrowing  = 1'b0;
    mask_dest  = 1'b0;
    lg_w       = 0;
    lg_ext     = 0;
    eew_lg     = 0;
    lg_data    = 0;
    lg_index   = 0;
    full_elems = (vl == vlmax) && (vstart == '0) && (lg_lmul >= 0);

    // Plain element-wise shape, refined per instruction below
    d.src2     = group(vs2, lg_lmul, sew);
    d.src1     = group(vs1, lg_lmul, sew);
    d.dst      = group(vd, lg_lmul, sew);
    if (is_ivx || is_ivi || is_mvx) begin
      d.src1.used = 1'b0;
      d.b_scalar  = 1'b1;
    end
    if (is_ivi) d.scalar = simm;

    unique case (opcode)
      // ======================================================================
      // Integer arithmetic, OPIVV / OPIVX / OPIVI
      // ======================================================================
      OPC_OP_V: begin
        if (funct3 == F3_IVV || is_ivx || is_ivi) begin
          d.known = 1'b1;
          unique case (funct6)
            6'b000000: d.op = LOP_ADD;
            6'b000010: d.op = LOP_SUB;
            6'b000011: d.op = LOP_RSUB;
            6'b000100: d.op = LOP_MINU;
            6'b000101: d.op = LOP_MIN;
            6'b000110: d.op = LOP_MAXU;
            6'b000111: d.op = LOP_MAX;
            6'b001001: d.op = LOP_AND;
            6'b001010: d.op = LOP_OR;
            6'b001011: d.op = LOP_XOR;
            6'b001100: begin
              d.cls = CL_XL;
              d.xop = (funct3 == F3_IVV) ? XOP_RGATHER : XOP_RGATHERX;
              if (is_ivi) d.scalar = uimm;
            end
            6'b001110: begin
              d.cls = CL_XL;
              if (funct3 == F3_IVV) begin
                d.xop  = XOP_RGATHER16;
                d.src1 = group(vs1, lg_lmul + 1 - int'(vsew), EW_16);
              end else begin
                d.xop = XOP_SLIDEUP;
                if (is_ivi) d.scalar = uimm;
              end
            end
            6'b001111: begin
              d.cls = CL_XL;
              d.xop = XOP_SLIDEDOWN;
              if (is_ivi) d.scalar = uimm;
            end
            6'b010000: begin
              d.op           = LOP_ADC;
              d.mask_operand = 1'b1;
            end
            6'b010001: begin
              d.op           = LOP_MADC;
              d.mask_operand = !vm_bit;
              mask_dest      = 1'b1;
            end
            6'b010010: begin
              d.op           = LOP_SBC;
              d.mask_operand = 1'b1;
            end
            6'b010011: begin
              d.op           = LOP_MSBC;
              d.mask_operand = !vm_bit;
              mask_dest      = 1'b1;
            end
            6'b010111: begin
              if (vm_bit) begin
                d.op        = LOP_MVB;
                d.src2.used = 1'b0;
              end else begin
                d.op           = LOP_MERGE;
                d.mask_operand = 1'b1;
              end
            end
            6'b011000: begin
              d.op      = LOP_MSEQ;
              mask_dest = 1'b1;
            end
            6'b011001: begin
              d.op      = LOP_MSNE;
              mask_dest = 1'b1;
            end
            6'b011010: begin
              d.op      = LOP_MSLTU;
              mask_dest = 1'b1;
            end
            6'b011011: begin
              d.op      = LOP_MSLT;
              mask_dest = 1'b1;
            end
            6'b011100: begin
              d.op      = LOP_MSLEU;
              mask_dest = 1'b1;
            end
            6'b011101: begin
              d.op      = LOP_MSLE;
              mask_dest = 1'b1;
            end
            6'b011110: begin
              d.op      = LOP_MSGTU;
              mask_dest = 1'b1;
            end
            6'b011111: begin
              d.op      = LOP_MSGT;
              mask_dest = 1'b1;
            end
            6'b100000: d.op = LOP_SADDU;
            6'b100001: d.op = LOP_SADD;
            6'b100010: d.op = LOP_SSUBU;
            6'b100011: d.op = LOP_SSUB;
            6'b100101: begin
              d.op = LOP_SLL;
              if (is_ivi) d.scalar = uimm;
            end
            6'b100111: begin
              if (is_ivi) begin
                // vmv<nr>r.v: whole registers, vl ignored, layout kept
                d.cls       = CL_XL;
                d.xop       = XOP_MVNR;
                d.xregs     = CNT_W'({1'b0, vs1[2:0]} + 4'd1);
                d.src2.regs = d.xregs;
                d.dst.regs  = d.xregs;
                d.dst_copy  = 1'b1;
                d.v0_rd     = 1'b0;
              end else begin
                d.op = LOP_SMUL;
              end
            end
            6'b101000: begin
              d.op = LOP_SRL;
              if (is_ivi) d.scalar = uimm;
            end
            6'b101001: begin
              d.op = LOP_SRA;
              if (is_ivi) d.scalar = uimm;
            end
            6'b101010: begin
              d.op = LOP_SSRL;
              if (is_ivi) d.scalar = uimm;
            end
            6'b101011: begin
              d.op = LOP_SSRA;
              if (is_ivi) d.scalar = uimm;
            end
            6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
              unique case (funct6[1:0])
                2'b00:   d.op = LOP_NSRL;
                2'b01:   d.op = LOP_NSRA;
                2'b10:   d.op = LOP_NCLIPU;
                default: d.op = LOP_NCLIP;
              endcase
              if (is_ivi) d.scalar = uimm;
              narrowing = 1'b1;
            end
            6'b110000, 6'b110001: begin
              d.cls  = CL_XL;
              d.xop  = funct6[0] ? XOP_WREDSUM : XOP_WREDSUMU;
              d.src1 = group(vs1, 0, wsew);
              d.dst  = group(vd, 0, wsew);
            end
            default:   d.known = 1'b0;
          endcase

          // ====================================================================
          // OPMVV / OPMVX
          // ====================================================================
        end else if (funct3 == F3_MVV || is_mvx) begin
          d.known = 1'b1;
          unique case (funct6)
            6'b000000, 6'b000001, 6'b000010, 6'b000011, 6'b000100, 6'b000101, 6'b000110,
            6'b000111: begin
              d.cls  = CL_XL;
              d.xop  = xop_e'(5'(XOP_REDSUM) + 5'(funct6[2:0]));
              d.src1 = group(vs1, 0, sew);
              d.dst  = group(vd, 0, sew);
            end
            6'b001000: d.op = LOP_AADDU;
            6'b001001: d.op = LOP_AADD;
            6'b001010: d.op = LOP_ASUBU;
            6'b001011: d.op = LOP_ASUB;
            6'b001110: begin
              d.cls = CL_XL;
              d.xop = XOP_SLIDE1UP;
            end
            6'b001111: begin
              d.cls = CL_XL;
              d.xop = XOP_SLIDE1DOWN;
            end
            6'b010000: begin
              d.cls = CL_XL;
              if (is_mvx) begin
                d.xop       = XOP_MV_SX;
                d.src2.used = 1'b0;
                d.dst       = group(vd, 0, sew);
                d.xregs     = CNT_W'(1);
                d.v0_rd     = 1'b0;
              end else begin
                d.src1.used = 1'b0;
                d.dst.used  = 1'b0;
                d.xres      = 1'b1;
                d.xregs     = CNT_W'(1);
                unique case (vs1)
                  5'b00000: begin
                    d.xop   = XOP_MV_XS;
                    d.src2  = group(vs2, 0, sew);
                    d.v0_rd = 1'b0;
                  end
                  5'b10000: begin
                    d.xop  = XOP_CPOP;
                    d.src2 = mask_group(vs2);
                  end
                  5'b10001: begin
                    d.xop  = XOP_FIRST;
                    d.src2 = mask_group(vs2);
                  end
                  default: d.known = 1'b0;
                endcase
              end
            end
            6'b010010: begin
              unique case (vs1[2:1])
                2'b01:   lg_ext = 3;
                2'b10:   lg_ext = 2;
                default: lg_ext = 1;
              endcase
              d.op        = vs1[0] ? LOP_SEXT : LOP_ZEXT;
              d.a_w       = (lg_ext == 3) ? OW_EXT8 : (lg_ext == 2) ? OW_EXT4 : OW_EXT2;
              d.src2      = group(vs2, lg_lmul - lg_ext, ew_of(int'(vsew) - lg_ext));
              d.sh2       = shift_of(lg_regs(lg_lmul), lg_lmul - lg_ext);
              d.src1.used = 1'b0;
              d.b_scalar  = 1'b0;
              if (vs1[4:3] != 2'b00 || vs1[2:1] == 2'b00) d.known = 1'b0;
            end
            6'b010100: begin
              d.src1.used = 1'b0;
              unique case (vs1)
                5'b00001, 5'b00010, 5'b00011: begin
                  d.cls   = CL_XL;
                  d.xop   = (vs1 == 5'b00001) ? XOP_MSBF : (vs1 == 5'b00010) ? XOP_MSOF : XOP_MSIF;
                  d.src2  = mask_group(vs2);
                  d.dst   = mask_group(vd);
                  d.xregs = CNT_W'(1);
                end
                5'b10000: begin
                  d.cls  = CL_XL;
                  d.xop  = XOP_IOTA;
                  d.src2 = mask_group(vs2);
                end
                5'b10001: begin
                  d.op        = LOP_VID;
                  d.src2.used = 1'b0;
                  d.b_scalar  = 1'b0;
                end
                default: d.known = 1'b0;
              endcase
            end
            6'b010111: begin
              d.cls   = CL_XL;
              d.xop   = XOP_COMPRESS;
              d.src1  = mask_group(vs1);
              d.v0_rd = 1'b0;
            end
            6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101, 6'b011110,
            6'b011111: begin
              unique case (funct6[2:0])
                3'b000:  d.op = LOP_MANDN;
                3'b001:  d.op = LOP_MAND;
                3'b010:  d.op = LOP_MOR;
                3'b011:  d.op = LOP_MXOR;
                3'b100:  d.op = LOP_MORN;
                3'b101:  d.op = LOP_MNAND;
                3'b110:  d.op = LOP_MNOR;
                default: d.op = LOP_MXNOR;
              endcase
              d.sew     = EW_1;
              d.act_w   = EW_1;
              d.src1    = mask_group(vs1);
              d.src2    = mask_group(vs2);
              d.lg_uops = 2'd0;
              d.vm      = 1'b1;
              d.v0_rd   = 1'b0;
              mask_dest = 1'b1;
            end
            6'b100000: d.op = LOP_DIVU;
            6'b100001: d.op = LOP_DIV;
            6'b100010: d.op = LOP_REMU;
            6'b100011: d.op = LOP_REM;
            6'b100100: d.op = LOP_MULHU;
            6'b100101: d.op = LOP_MUL;
            6'b100110: d.op = LOP_MULHSU;
            6'b100111: d.op = LOP_MULH;
            6'b101001, 6'b101011, 6'b101101, 6'b101111: begin
              unique case (funct6[2:1])
                2'b00:   d.op = LOP_MADD;
                2'b01:   d.op = LOP_NMSUB;
                2'b10:   d.op = LOP_MACC;
                default: d.op = LOP_NMSAC;
              endcase
              d.c_used = 1'b1;
              d.srcd   = d.dst;
            end
            6'b110000, 6'b110001, 6'b110010, 6'b110011, 6'b110100, 6'b110101, 6'b110110,
            6'b110111: begin
              unique case (funct6[1:0])
                2'b00:   d.op = LOP_WADDU;
                2'b01:   d.op = LOP_ADD;
                2'b10:   d.op = LOP_WSUBU;
                default: d.op = LOP_SUB;
              endcase
              widening = 1'b1;
              if (funct6[2]) begin
                d.a_w  = OW_WIDE;
                d.src2 = group(vs2, lg_lmul + 1, wsew);
              end
            end
            6'b111000, 6'b111010, 6'b111011: begin
              unique case (funct6[1:0])
                2'b00:   d.op = LOP_MULHU;
                2'b10:   d.op = LOP_MULHSU;
                default: d.op = LOP_MUL;
              endcase
              widening = 1'b1;
            end
            6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
              unique case (funct6[1:0])
                2'b00:   d.op = LOP_WMACCU;
                2'b01:   d.op = LOP_MACC;
                2'b10:   d.op = LOP_WMACCUS;
                default: d.op = LOP_WMACCSU;
              endcase
              d.c_used = 1'b1;
              widening = 1'b1;
            end
            default:   d.known = 1'b0;
          endcase
        end
      end

      // ======================================================================
      // Loads and stores
      // ======================================================================
      OPC_LOAD, OPC_STORE: begin
        d.known    = 1'b1;
        d.store    = (opcode == OPC_STORE);
        d.cls      = d.store ? CL_STORE : CL_LOAD;
        d.nf       = nf;
        d.scalar   = rs1_i;
        d.b_scalar = 1'b0;
        d.src1     = '0;
        unique case (instr_i[14:12])
          3'b000:  eew_lg = 0;
          3'b101:  eew_lg = 1;
          3'b110:  eew_lg = 2;
          3'b111:  eew_lg = 3;
          default: d.known = 1'b0;
        endcase

        lg_data  = lg_lmul + eew_lg - int'(vsew);
        lg_index = lg_lmul;
        d.src2   = '0;
        unique case (mop)
          2'b00: begin
            unique case (lumop)
              5'b10000: begin
                d.mode = VM_UNIT;
                d.ff   = 1'b1;
              end
              5'b01000: d.mode = VM_WHOLE;
              5'b01011: d.mode = VM_MASK;
              5'b00000: d.mode = VM_UNIT;
              default:  d.known = 1'b0;
            endcase
          end
          2'b10:   d.mode = VM_STRIDED;
          2'b01:   d.mode = VM_IDX_UNO;
          default: d.mode = VM_IDX_ORD;
        endcase

        if (d.mode == VM_IDX_UNO || d.mode == VM_IDX_ORD) begin
          // Data at SEW and LMUL, indices at the encoded width
          lg_index   = lg_lmul + eew_lg - int'(vsew);
          lg_data    = lg_lmul;
          d.eew      = ew_of(eew_lg);
          d.src2     = group(vs2, lg_index, ew_of(eew_lg));
          d.idx_regs = regs_of(lg_index);
          d.dst      = group(vd, lg_data, sew);
        end else begin
          d.eew = ew_of(eew_lg);
          d.dst = group(vd, lg_data, ew_of(eew_lg));
        end
        d.data_regs = regs_of(lg_data);
        d.dst.regs = CNT_W'(d.data_regs * ({1'b0, nf} + 4'd1));
        d.chain_wr = (nf == 3'd0);
        d.dst_partial = !(vm_bit && !d.ff && full_elems && (lg_data >= 0));

        // A whole-register load resumed at a nonzero vstart keeps the bytes
        // below it, so its destination is brought to the load's layout first
        if (d.mode == VM_WHOLE) begin
          d.data_regs   = CNT_W'({1'b0, nf} + 4'd1);
          d.dst.regs    = d.data_regs;
          d.dst_partial = (vstart != '0);
          d.chain_wr    = 1'b1;
          d.v0_rd       = 1'b0;
        end
        // Mask loads and stores move ceil(vl / 8) bytes in the mask layout. The
        // command names EW_1 so that every reader of it sees the layout written.
        if (d.mode == VM_MASK) begin
          d.eew         = EW_1;
          d.dst         = mask_group(vd);
          d.data_regs   = CNT_W'(1);
          d.vl          = VL_W'((vl + VL_W'(7)) >> 3);
          d.dst_partial = 1'b1;
          d.v0_rd       = 1'b0;
        end

        if (d.store) begin
          d.srcd = d.dst;
          d.dst  = '0;
        end
        d.noop = (d.mode != VM_WHOLE) && ((d.vl == '0) || (vstart >= d.vl));
      end

      default: d.known = 1'b0;
    endcase

    // ========================================================================
    // Shapes of widening, narrowing and mask-writing operations
    // ========================================================================
    if (d.cls == CL_ARITH && d.known) begin
      if (widening) begin
        lg_w      = lg_lmul + 1;
        d.d_w     = OW_WIDE;
        d.act_w   = wsew;
        d.dst     = group(vd, lg_w, wsew);
        d.lg_uops = 2'(lg_regs(lg_w));
        if (d.a_w != OW_WIDE) d.sh2 = shift_of(lg_regs(lg_w), lg_lmul);
        d.sh1 = shift_of(lg_regs(lg_w), lg_lmul);
        if (d.c_used) d.srcd = d.dst;
        full_elems = full_elems && (lg_w >= 0);
      end
      if (narrowing) begin
        lg_w      = lg_lmul + 1;
        d.narrow  = 1'b1;
        d.a_w     = OW_WIDE;
        d.act_w   = wsew;
        d.src2    = group(vs2, lg_w, wsew);
        d.lg_uops = 2'(lg_regs(lg_w));
        d.sh1     = shift_of(lg_regs(lg_w), lg_lmul);
        d.shd     = shift_of(lg_regs(lg_w), lg_lmul);
      end
      if (mask_dest) begin
        d.d_w      = OW_MASK;
        d.dst      = mask_group(vd);
        d.srcd     = d.dst;
        d.c_used   = 1'b1;
        d.shd      = d.lg_uops;
        d.mask_rmw = (d.lg_uops != 2'd0) && (d.sew != EW_8);
        full_elems = (vl == VL_W'(VLEN)) && (vstart == '0);
      end
      d.dst_partial = !((vm_bit || d.mask_operand) && full_elems);
      d.noop        = no_elems;

      // A destination register read as a source at another layout can be
      // held at one layout only. It is kept at the source layout, and its old
      // value goes to a lane save slot at the destination layout, which
      // supplies the bits the instruction keeps.
      if (d.dst_partial) begin
        if (d.src1.used && d.src1.lay != d.dst.lay) begin
          d.merge = d.merge | group_mask(d.src1.base, d.src1.regs);
        end
        if (d.src2.used && d.src2.lay != d.dst.lay) begin
          d.merge = d.merge | group_mask(d.src2.base, d.src2.regs);
        end
        d.merge = d.merge & group_mask(d.dst.base, d.dst.regs);
      end
    end

    if (d.cls == CL_XL && d.known) begin
      d.dst_partial = !(vm_bit && full_elems) ||
                      d.xop inside {XOP_SLIDEUP, XOP_COMPRESS, XOP_MV_SX, XOP_REDSUM,
                                    XOP_REDAND, XOP_REDOR, XOP_REDXOR, XOP_REDMINU,
                                    XOP_REDMIN, XOP_REDMAXU, XOP_REDMAX, XOP_WREDSUMU,
                                    XOP_WREDSUM, XOP_MSBF, XOP_MSIF, XOP_MSOF};
      d.noop = !(d.xop inside {XOP_MVNR, XOP_MV_XS, XOP_CPOP, XOP_FIRST}) && no_elems;
      if (d.xop == XOP_MVNR) d.dst_partial = 1'b0;

      // The cross-lane unit reads the old vd and rewrites it whole, so an
      // element-0 write needs no relayout of its destination
      d.dst_whole = d.xop inside {XOP_MV_SX, XOP_REDSUM, XOP_REDAND, XOP_REDOR, XOP_REDXOR,
                                  XOP_REDMINU, XOP_REDMIN, XOP_REDMAXU, XOP_REDMAX,
                                  XOP_WREDSUMU, XOP_WREDSUM};
      if (d.dst_whole) d.dst_partial = 1'b0;
    end

    if (!d.known) d.noop = 1'b1;
  end

  assign instr_o = d;

endmodule
