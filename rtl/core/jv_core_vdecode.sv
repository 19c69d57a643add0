// ============================================================================
// jv_core_vdecode.sv : RVV Zve64x decode and legality checks
// ============================================================================

module jv_core_vdecode (
    input  logic [31:0] instr_i,
    // vill and the SEW and LMUL fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [63:0] vtype_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [8:0]  vl_i,
    input  logic        vstart_zero_i,
    input  logic        vs_off_i,
    output logic        vector_o,
    output logic        illegal_o,
    output logic        vec_o,
    output logic        vset_o,
    output logic        vmem_o,
    output logic        vstore_o,
    output logic        vxres_o,
    output logic        vrange_o,
    output logic [1:0]  veew_o,
    output logic        rd_we_o,
    output logic        rs1_used_o,
    output logic        rs2_used_o,
    output logic [63:0] imm_o
);

  // ==========================================================================
  // Encoding fields
  // ==========================================================================
  localparam logic [6:0] OPC_LOAD_FP  = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP_V     = 7'b1010111;

  localparam logic [2:0] F3_IVV = 3'b000;
  localparam logic [2:0] F3_MVV = 3'b010;
  localparam logic [2:0] F3_IVI = 3'b011;
  localparam logic [2:0] F3_IVX = 3'b100;
  localparam logic [2:0] F3_MVX = 3'b110;
  localparam logic [2:0] F3_CFG = 3'b111;

  localparam logic [1:0] MOP_UNIT    = 2'b00;
  localparam logic [1:0] MOP_STRIDED = 2'b10;

  localparam logic [4:0] UMOP_NORMAL = 5'b00000;
  localparam logic [4:0] UMOP_WHOLE  = 5'b01000;
  localparam logic [4:0] UMOP_MASK   = 5'b01011;
  localparam logic [4:0] UMOP_FOF    = 5'b10000;

  // Register-group checks applied after the format is known
  typedef enum logic [4:0] {
    CHK_NONE,
    CHK_SSS,
    CHK_MSS,
    CHK_DSS,
    CHK_DDS,
    CHK_SDS,
    CHK_RED,
    CHK_WRED,
    CHK_SLIDEUP,
    CHK_SLIDEDOWN,
    CHK_GATHER,
    CHK_GATHER16,
    CHK_COMPRESS,
    CHK_MERGE,
    CHK_CARRY,
    CHK_MASK,
    CHK_XUNARY,
    CHK_MVSX,
    CHK_EXT,
    CHK_MUNARY,
    CHK_MVNR
  } check_e;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic       vm;
  logic [4:0] vd;
  logic [4:0] vs1;
  logic [4:0] vs2;
  logic [2:0] nf;
  logic       mew;
  logic [1:0] mop;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct6 = instr_i[31:26];
  assign vm     = instr_i[25];
  assign vd     = instr_i[11:7];
  assign vs1    = instr_i[19:15];
  assign vs2    = instr_i[24:20];
  assign nf     = instr_i[31:29];
  assign mew    = instr_i[28];
  assign mop    = instr_i[27:26];

  // Current vtype; sizes are log2 of registers, fractional groups below zero
  logic              vill;
  logic [2:0]        vsew;
  logic signed [4:0] lmul;
  logic signed [4:0] wide;

  assign vill = vtype_i[63];
  assign vsew = vtype_i[5:3];
  assign lmul = 5'(signed'(vtype_i[2:0]));
  assign wide = lmul + 5'sd1;

  // ==========================================================================
  // Group helpers
  // ==========================================================================
  function automatic logic [4:0] group_regs(logic signed [4:0] size_log);
    if (size_log <= 0) return 5'd1;
    if (size_log >= 5'sd3) return 5'd8;
    return 5'd1 << size_log[1:0];
  endfunction

  function automatic logic aligned(logic [4:0] index, logic signed [4:0] size_log);
    return (index & (group_regs(size_log) - 5'd1)) == '0;
  endfunction

  function automatic logic overlap(logic [5:0] a, logic signed [4:0] a_log, logic [5:0] b,
                                   logic signed [4:0] b_log);
    logic [5:0] a_end;
    logic [5:0] b_end;
    a_end = a + 6'(group_regs(a_log));
    b_end = b + 6'(group_regs(b_log));
    return (a < b_end) && (b < a_end);
  endfunction

  // A narrow source may sit in the highest-numbered part of a wide group
  function automatic logic overlap_widen(logic [4:0] a, logic signed [4:0] a_log, logic [4:0] b,
                                         logic signed [4:0] b_log);
    logic [5:0] b_next;
    b_next = {1'b0, b} + 6'(group_regs(b_log));
    if ((a < b) && overlap({1'b0, a}, a_log, {1'b0, b}, b_log) &&
        !overlap({1'b0, a}, a_log, b_next, b_log)) begin
      return 1'b0;
    end
    return overlap({1'b0, a}, a_log, {1'b0, b}, b_log);
  endfunction

  function automatic logic overlap_count(logic [4:0] a, logic [4:0] a_regs, logic [4:0] b,
                                         logic [4:0] b_regs);
    return ({1'b0, a} < {1'b0, b} + {1'b0, b_regs}) && ({1'b0, b} < {1'b0, a} + {1'b0, a_regs});
  endfunction

  function automatic logic overlap_mixed(logic [4:0] a, logic signed [4:0] a_log, logic [4:0] b,
                                         logic signed [4:0] b_log);
    if (b_log < 0) return overlap({1'b0, a}, a_log, {1'b0, b}, b_log);
    return overlap_widen(a, a_log, b, b_log);
  endfunction

  // ==========================================================================
  // Arithmetic format table
  // ==========================================================================
  logic       fmt_ok;
  logic       no_e64;
  logic       form_v;
  logic       form_x;
  logic       form_i;
  check_e     check;

  assign form_v = (funct3 == F3_IVV) || (funct3 == F3_MVV);
  assign form_x = (funct3 == F3_IVX) || (funct3 == F3_MVX);
  assign form_i = (funct3 == F3_IVI);

  always_comb begin
    fmt_ok = 1'b0;
    no_e64 = 1'b0;
    check  = CHK_SSS;

    unique case (funct3)
      F3_IVV, F3_IVX, F3_IVI: begin
        unique case (funct6)
          6'b000000, 6'b001001, 6'b001010, 6'b001011, 6'b100000, 6'b100001, 6'b100101,
          6'b101000, 6'b101001, 6'b101010, 6'b101011: fmt_ok = 1'b1;
          6'b000010, 6'b000100, 6'b000101, 6'b000110, 6'b000111, 6'b100010,
          6'b100011: fmt_ok = !form_i;
          6'b000011: fmt_ok = !form_v;
          6'b001100: begin
            fmt_ok = 1'b1;
            check  = CHK_GATHER;
          end
          6'b001110: begin
            fmt_ok = 1'b1;
            check  = form_v ? CHK_GATHER16 : CHK_SLIDEUP;
          end
          6'b001111: begin
            fmt_ok = !form_v;
            check  = CHK_SLIDEDOWN;
          end
          6'b010000: begin
            fmt_ok = 1'b1;
            check  = CHK_CARRY;
          end
          6'b010010: begin
            fmt_ok = !form_i;
            check  = CHK_CARRY;
          end
          6'b010001: begin
            fmt_ok = 1'b1;
            check  = CHK_MSS;
          end
          6'b010011: begin
            fmt_ok = !form_i;
            check  = CHK_MSS;
          end
          6'b010111: begin
            fmt_ok = 1'b1;
            check  = CHK_MERGE;
          end
          6'b011000, 6'b011001, 6'b011100, 6'b011101: begin
            fmt_ok = 1'b1;
            check  = CHK_MSS;
          end
          6'b011010, 6'b011011: begin
            fmt_ok = !form_i;
            check  = CHK_MSS;
          end
          6'b011110, 6'b011111: begin
            fmt_ok = !form_v;
            check  = CHK_MSS;
          end
          6'b100111: begin
            fmt_ok = 1'b1;
            no_e64 = !form_i;
            check  = form_i ? CHK_MVNR : CHK_SSS;
          end
          6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
            fmt_ok = 1'b1;
            check  = CHK_SDS;
          end
          6'b110000, 6'b110001: begin
            fmt_ok = form_v;
            check  = CHK_WRED;
          end
          default: fmt_ok = 1'b0;
        endcase
      end

      F3_MVV, F3_MVX: begin
        unique case (funct6)
          6'b000000, 6'b000001, 6'b000010, 6'b000011, 6'b000100, 6'b000101, 6'b000110,
          6'b000111: begin
            fmt_ok = form_v;
            check  = CHK_RED;
          end
          6'b001000, 6'b001001, 6'b001010, 6'b001011, 6'b100000, 6'b100001, 6'b100010,
          6'b100011, 6'b100101, 6'b101001, 6'b101011, 6'b101101, 6'b101111: fmt_ok = 1'b1;
          6'b100100, 6'b100110, 6'b100111: begin
            fmt_ok = 1'b1;
            no_e64 = 1'b1;
          end
          6'b001110: begin
            fmt_ok = form_x;
            check  = CHK_SLIDEUP;
          end
          6'b001111: begin
            fmt_ok = form_x;
            check  = CHK_SLIDEDOWN;
          end
          6'b010000: begin
            fmt_ok = 1'b1;
            check  = form_v ? CHK_XUNARY : CHK_MVSX;
          end
          6'b010010: begin
            fmt_ok = form_v;
            check  = CHK_EXT;
          end
          6'b010100: begin
            fmt_ok = form_v;
            check  = CHK_MUNARY;
          end
          6'b010111: begin
            fmt_ok = form_v;
            check  = CHK_COMPRESS;
          end
          6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101, 6'b011110,
          6'b011111: begin
            fmt_ok = form_v;
            check  = CHK_MASK;
          end
          6'b110000, 6'b110001, 6'b110010, 6'b110011, 6'b111000, 6'b111010, 6'b111011,
          6'b111100, 6'b111101, 6'b111111: begin
            fmt_ok = 1'b1;
            check  = CHK_DSS;
          end
          6'b111110: begin
            fmt_ok = form_x;
            check  = CHK_DSS;
          end
          6'b110100, 6'b110101, 6'b110110, 6'b110111: begin
            fmt_ok = 1'b1;
            check  = CHK_DDS;
          end
          default: fmt_ok = 1'b0;
        endcase
      end

      default: fmt_ok = 1'b0;
    endcase
  end

  // ==========================================================================
  // Arithmetic register-group rules
  // ==========================================================================
  logic              arith_ok;
  logic              arith_xres;
  logic              arith_novtype;
  logic              vm_rule;
  logic signed [4:0] gather_emul;
  logic signed [4:0] ext_src;
  logic [1:0]        ext_div;
  logic signed [4:0] nr_log;

  assign vm_rule     = vm || (vd != 5'd0);
  assign gather_emul = 5'sd1 - 5'(signed'({2'b00, vsew})) + lmul;

  always_comb begin
    unique case (vs1[2:1])
      2'b01:   ext_div = 2'd3;
      2'b10:   ext_div = 2'd2;
      default: ext_div = 2'd1;
    endcase
    ext_src = lmul - 5'(signed'({1'b0, ext_div}));
    unique case (vs1[2:0])
      3'd1:    nr_log = 5'sd1;
      3'd3:    nr_log = 5'sd2;
      3'd7:    nr_log = 5'sd3;
      default: nr_log = 5'sd0;
    endcase
  end

  always_comb begin
    arith_ok      = fmt_ok && !(no_e64 && vsew == 3'd3);
    arith_xres    = 1'b0;
    arith_novtype = 1'b0;

    unique case (check)
      CHK_SSS: begin
        arith_ok &= vm_rule && aligned(vd, lmul) && aligned(vs2, lmul) &&
                    (!form_v || aligned(vs1, lmul));
      end
      CHK_MSS: begin
        arith_ok &= aligned(vs2, lmul) &&
                    ((vd == vs2) || !overlap({1'b0, vd}, 5'sd0, {1'b0, vs2}, lmul));
        if (form_v) begin
          arith_ok &= aligned(vs1, lmul) &&
                      ((vd == vs1) || !overlap({1'b0, vd}, 5'sd0, {1'b0, vs1}, lmul));
        end
      end
      CHK_DSS: begin
        arith_ok &= (lmul <= 5'sd2) && (vsew <= 3'd2) && vm_rule && aligned(vd, wide) &&
                    aligned(vs2, lmul) && !overlap_mixed(vd, wide, vs2, lmul);
        if (form_v) begin
          arith_ok &= aligned(vs1, lmul) && !overlap_mixed(vd, wide, vs1, lmul);
        end
      end
      CHK_DDS: begin
        arith_ok &= (lmul <= 5'sd2) && (vsew <= 3'd2) && vm_rule && aligned(vd, wide) &&
                    aligned(vs2, wide);
        if (form_v) begin
          arith_ok &= aligned(vs1, lmul) && !overlap_mixed(vd, wide, vs1, lmul);
        end
      end
      CHK_SDS: begin
        arith_ok &= (lmul <= 5'sd2) && (vsew <= 3'd2) && vm_rule && aligned(vs2, wide) &&
                    aligned(vd, lmul) &&
                    ((vd == vs2) || !overlap({1'b0, vd}, lmul, {1'b0, vs2}, wide));
        if (form_v) begin
          arith_ok &= aligned(vs1, lmul);
        end
      end
      CHK_RED: arith_ok &= aligned(vs2, lmul);
      CHK_WRED: arith_ok &= (vsew <= 3'd2) && aligned(vs2, lmul);
      CHK_SLIDEUP: begin
        arith_ok &= vm_rule && aligned(vd, lmul) && aligned(vs2, lmul) && (vd != vs2);
      end
      CHK_SLIDEDOWN: arith_ok &= vm_rule && aligned(vd, lmul) && aligned(vs2, lmul);
      CHK_GATHER: begin
        arith_ok &= vm_rule && aligned(vd, lmul) && aligned(vs2, lmul) && (vd != vs2);
        if (form_v) begin
          arith_ok &= aligned(vs1, lmul) && (vd != vs1);
        end
      end
      CHK_GATHER16: begin
        arith_ok &= vm_rule && (gather_emul >= -5'sd3) && (gather_emul <= 5'sd3) &&
                    aligned(vd, lmul) && aligned(vs2, lmul) && aligned(vs1, gather_emul) &&
                    !overlap({1'b0, vd}, lmul, {1'b0, vs1}, gather_emul) && (vd != vs2);
      end
      CHK_COMPRESS: begin
        arith_ok &= vm && aligned(vd, lmul) && aligned(vs2, lmul) && (vd != vs2) &&
                    !overlap({1'b0, vd}, lmul, {1'b0, vs1}, 5'sd0);
      end
      CHK_MERGE: begin
        if (vm) begin
          arith_ok &= (vs2 == 5'd0) && aligned(vd, lmul) && (!form_v || aligned(vs1, lmul));
        end else begin
          arith_ok &= (vd != 5'd0) && aligned(vd, lmul) && aligned(vs2, lmul) &&
                      (!form_v || aligned(vs1, lmul));
        end
      end
      CHK_CARRY: begin
        arith_ok &= !vm && (vd != 5'd0) && aligned(vd, lmul) && aligned(vs2, lmul) &&
                    (!form_v || aligned(vs1, lmul));
      end
      CHK_MASK: arith_ok &= vm;
      CHK_XUNARY: begin
        arith_xres = 1'b1;
        arith_ok &= ((vs1 == 5'b00000) && vm) || (vs1 == 5'b10000) || (vs1 == 5'b10001);
      end
      CHK_MVSX: arith_ok &= vm && (vs2 == 5'd0);
      CHK_EXT: begin
        arith_ok &= (vs1[4:3] == 2'b00) && (vs1[2:1] != 2'b00) && vm_rule &&
                    (vsew >= 3'({1'b0, ext_div})) && (ext_src >= -5'sd3) &&
                    aligned(vd, lmul) && aligned(vs2, ext_src) &&
                    !overlap_mixed(vd, lmul, vs2, ext_src);
      end
      CHK_MUNARY: begin
        unique case (vs1)
          5'b00001, 5'b00010, 5'b00011: arith_ok &= vm_rule && (vd != vs2);
          5'b10000: begin
            arith_ok &= vm_rule && aligned(vd, lmul) &&
                        !overlap({1'b0, vd}, lmul, {1'b0, vs2}, 5'sd0);
          end
          5'b10001: arith_ok &= vm_rule && (vs2 == 5'd0) && aligned(vd, lmul);
          default:  arith_ok = 1'b0;
        endcase
      end
      CHK_MVNR: begin
        arith_novtype = 1'b1;
        arith_ok &= vm && (vs1[4:3] == 2'b00) &&
                    ((vs1[2:0] == 3'd0) || (vs1[2:0] == 3'd1) || (vs1[2:0] == 3'd3) ||
                     (vs1[2:0] == 3'd7)) &&
                    aligned(vd, nr_log) && aligned(vs2, nr_log);
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Arithmetic source EEW rules
  // ==========================================================================
  // A register read at two EEWs is reserved. The mask counts as EEW 1, and
  // an aligned group holds v0 only when its base is v0.
  logic vs2_data;
  logic vs1_data;
  logic accumulate;
  logic arith_eew_ok;

  always_comb begin
    vs2_data = 1'b0;
    vs1_data = 1'b0;
    unique case (check)
      CHK_SSS, CHK_MSS, CHK_DSS, CHK_DDS, CHK_SDS, CHK_RED, CHK_WRED, CHK_SLIDEUP,
      CHK_SLIDEDOWN, CHK_GATHER, CHK_GATHER16, CHK_CARRY, CHK_EXT: begin
        vs2_data = 1'b1;
        vs1_data = form_v;
      end
      CHK_MERGE: begin
        vs2_data = !vm;
        vs1_data = form_v;
      end
      default: ;
    endcase
  end

  assign accumulate = (funct3 == F3_MVV || funct3 == F3_MVX) && (funct6[5:2] == 4'b1111);

  always_comb begin
    arith_eew_ok = vm || !((vs2_data && vs2 == 5'd0) || (vs1_data && vs1 == 5'd0));

    unique case (check)
      CHK_DDS, CHK_SDS: begin
        if (form_v) arith_eew_ok &= !overlap({1'b0, vs1}, lmul, {1'b0, vs2}, wide);
      end
      CHK_WRED:     arith_eew_ok &= !overlap({1'b0, vs1}, 5'sd0, {1'b0, vs2}, lmul);
      CHK_COMPRESS: arith_eew_ok &= !overlap({1'b0, vs1}, 5'sd0, {1'b0, vs2}, lmul);
      CHK_GATHER16: begin
        arith_eew_ok &= (vsew == 3'd1) || !overlap({1'b0, vs1}, gather_emul, {1'b0, vs2}, lmul);
      end
      // The wide accumulator of vwmacc is a source as well
      CHK_DSS: begin
        if (accumulate) begin
          arith_eew_ok &= !overlap({1'b0, vs2}, lmul, {1'b0, vd}, wide);
          if (form_v) arith_eew_ok &= !overlap({1'b0, vs1}, lmul, {1'b0, vd}, wide);
        end
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Memory rules
  // ==========================================================================
  logic              mem_store;
  logic              width_ok;
  logic [1:0]        eew;
  logic [3:0]        fields;
  logic signed [4:0] data_emul;
  logic signed [4:0] index_emul;
  logic [4:0]        data_regs;
  logic [4:0]        lmul_regs;
  logic              mem_ok;
  logic              mem_whole;
  logic              mem_mask;
  logic              mem_unit;
  logic              mem_indexed;
  logic [8:0]        seg_fit;
  logic signed [4:0] whole_log;

  assign mem_store = (opcode == OPC_STORE_FP);
  assign fields    = {1'b0, nf} + 4'd1;

  always_comb begin
    width_ok = 1'b1;
    unique case (funct3)
      3'b000:  eew = 2'd0;
      3'b101:  eew = 2'd1;
      3'b110:  eew = 2'd2;
      3'b111:  eew = 2'd3;
      default: begin
        eew      = 2'd0;
        width_ok = 1'b0;
      end
    endcase
  end

  assign data_emul   = 5'(signed'({3'b000, eew})) - 5'(signed'({2'b00, vsew})) + lmul;
  assign index_emul  = data_emul;
  assign data_regs   = group_regs(data_emul);
  assign lmul_regs   = group_regs(lmul);
  assign mem_unit    = (mop == MOP_UNIT);
  assign mem_indexed = mop[0];
  assign mem_whole   = mem_unit && (vs2 == UMOP_WHOLE);
  assign mem_mask    = mem_unit && (vs2 == UMOP_MASK);

  always_comb begin
    unique case (nf)
      3'd1:    whole_log = 5'sd1;
      3'd3:    whole_log = 5'sd2;
      3'd7:    whole_log = 5'sd3;
      default: whole_log = 5'sd0;
    endcase
  end

  // Indexed segment loads keep every field clear of the index group
  always_comb begin
    seg_fit = '0;
    for (int field = 0; field < 8; field++) begin
      logic [5:0] seg_vd;
      logic       fit;
      seg_vd = {1'b0, vd} + 6'(lmul_regs) * 6'(field);
      fit    = 1'b1;
      if (32'(field) < 32'(fields)) begin
        if (eew > vsew[1:0] && vsew <= 3'd3) begin
          if (seg_vd != {1'b0, vs2}) begin
            fit &= !overlap(seg_vd, lmul, {1'b0, vs2}, index_emul);
          end
        end else if (eew < vsew[1:0]) begin
          if (index_emul < 0 || seg_vd[5]) begin
            fit &= !overlap(seg_vd, lmul, {1'b0, vs2}, index_emul);
          end else begin
            fit &= !overlap_widen(seg_vd[4:0], lmul, vs2, index_emul);
          end
        end
        if (nf != 3'd0) begin
          fit &= !overlap(seg_vd, lmul, {1'b0, vs2}, index_emul);
        end
      end
      seg_fit[field] = fit;
    end
    seg_fit[8] = 1'b1;
  end

  always_comb begin
    mem_ok = width_ok && !mew;
    if (mem_unit && (vs2 == UMOP_WHOLE)) begin
      mem_ok &= vm && (nf == 3'd0 || nf == 3'd1 || nf == 3'd3 || nf == 3'd7) &&
                aligned(vd, whole_log) && (!mem_store || funct3 == 3'b000);
    end else if (mem_unit && (vs2 == UMOP_MASK)) begin
      mem_ok &= vm && (nf == 3'd0) && (funct3 == 3'b000);
    end else if (mem_indexed) begin
      mem_ok &= (index_emul >= -5'sd3) && (index_emul <= 5'sd3) && aligned(vd, lmul) &&
                aligned(vs2, index_emul) && ({1'b0, fields} * lmul_regs <= 9'd8) &&
                ({1'b0, vd} + 6'({2'b00, fields} * lmul_regs) <= 6'd32);
      if (!mem_store) begin
        mem_ok &= vm_rule && (&seg_fit);
      end
    end else begin
      mem_ok &= (!mem_unit || vs2 == UMOP_NORMAL || (vs2 == UMOP_FOF && !mem_store)) &&
                (data_emul >= -5'sd3) && (data_emul <= 5'sd3) && aligned(vd, data_emul) &&
                ({1'b0, fields} * data_regs <= 9'd8) &&
                ({1'b0, vd} + 6'({2'b00, fields} * data_regs) <= 6'd32);
      if (!mem_store) begin
        mem_ok &= vm_rule;
      end
    end
  end

  // Store data and index groups at two EEWs, or holding the mask
  logic [4:0] store_regs;
  logic       mem_eew_ok;

  assign store_regs = 5'({1'b0, fields} * lmul_regs);

  always_comb begin
    mem_eew_ok = 1'b1;
    if (!vm && mem_store && vd == 5'd0) mem_eew_ok = 1'b0;
    if (!vm && mem_indexed && vs2 == 5'd0) mem_eew_ok = 1'b0;
    if (mem_store && mem_indexed && ({1'b0, eew} != vsew) &&
        overlap_count(vd, store_regs, vs2, group_regs(index_emul))) begin
      mem_eew_ok = 1'b0;
    end
  end

  // ==========================================================================
  // Unit-stride byte span
  // ==========================================================================
  logic [11:0] span_bytes;

  always_comb begin
    if (mem_whole) begin
      span_bytes = {3'd0, fields, 5'd0};
    end else if (mem_mask) begin
      span_bytes = ({3'd0, vl_i} + 12'd7) >> 3;
    end else begin
      span_bytes = 12'(({3'd0, vl_i} << eew) * {8'd0, fields});
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  logic is_opv;
  logic is_mem;
  logic is_cfg;
  logic cfg_ok;
  logic needs_vtype;

  assign is_opv   = (opcode == OPC_OP_V);
  assign is_mem   = (opcode == OPC_LOAD_FP) || (opcode == OPC_STORE_FP);
  assign is_cfg   = is_opv && (funct3 == F3_CFG);
  assign vector_o = is_opv || is_mem;

  // vsetvli, vsetivli and vsetvl
  assign cfg_ok = !instr_i[31] || instr_i[30] || (instr_i[29:25] == 5'd0);

  assign needs_vtype = !(is_mem && mem_whole) && !(is_opv && arith_novtype);

  always_comb begin
    illegal_o  = 1'b0;
    vec_o      = 1'b0;
    vset_o     = 1'b0;
    vmem_o     = 1'b0;
    vstore_o   = 1'b0;
    vxres_o    = 1'b0;
    vrange_o   = 1'b0;
    veew_o     = eew;
    rd_we_o    = 1'b0;
    rs1_used_o = 1'b0;
    rs2_used_o = 1'b0;
    imm_o      = '0;

    if (is_cfg) begin
      vset_o     = 1'b1;
      rd_we_o    = 1'b1;
      rs1_used_o = !(instr_i[31] && instr_i[30]);
      rs2_used_o = instr_i[31] && !instr_i[30];
      illegal_o  = !cfg_ok;
    end else if (is_opv) begin
      vec_o      = 1'b1;
      vxres_o    = arith_xres;
      rd_we_o    = arith_xres;
      rs1_used_o = form_x;
      illegal_o  = !arith_ok || !arith_eew_ok || !vstart_zero_i;
    end else if (is_mem) begin
      vec_o      = 1'b1;
      vmem_o     = 1'b1;
      vstore_o   = mem_store;
      vrange_o   = mem_unit;
      rs1_used_o = 1'b1;
      rs2_used_o = (mop == MOP_STRIDED);
      imm_o      = {52'd0, span_bytes - ((span_bytes == '0) ? 12'd0 : 12'd1)};
      illegal_o  = !mem_ok || !mem_eew_ok;
    end

    if (vector_o && (vs_off_i || (needs_vtype && !is_cfg && vill))) begin
      illegal_o = 1'b1;
    end
  end

endmodule
