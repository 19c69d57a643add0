// ============================================================================
// jv_vlane.sv : Vector lane, register slice and arithmetic pipeline
// ============================================================================

module jv_vlane
  import jv_vec_pkg::*;
  import jv_vlane_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] lane_i,

    jv_varith_if.lane arith,

    jv_vrf_if.vrf vlsu_ld,
    jv_vrf_if.vrf vlsu_st,
    jv_vrf_if.vrf vlsu_ix,
    jv_vrf_if.vrf vxl,

    jv_vsave_if.lane save,

    output logic [LANE_W-1:0] v0_o
);

  localparam int unsigned POS_W = 12;
  localparam int unsigned SAVE_SLOTS = 4;

  // ==========================================================================
  // Issue
  // ==========================================================================
  // A divide or a SEW 64 multiply holds ready low from the cycle after issue
  // until the cycle after its write, so its late write meets no other.
  logic      hold_q;
  logic      take;
  logic      take_long;
  lane_uop_t uop;

  assign uop = arith.uop;
  assign arith.ready = !hold_q;
  assign take = arith.valid && arith.ready;
  assign take_long = take && (op_unit(
      uop.op
  ) == UNIT_DIV || (op_unit(
      uop.op
  ) == UNIT_MAC && uop.sew == EW_64 && uop.d_w != OW_WIDE));

  // ==========================================================================
  // Register file
  // ==========================================================================
  logic [LANE_W-1:0] a_data;
  logic [LANE_W-1:0] b_data;
  logic [LANE_W-1:0] c_data;
  logic              wr_en;
  logic [VREG_W-1:0] wr_reg;
  logic [LANE_W-1:0] wr_data;
  logic [LANE_W-1:0] wr_bits;

  jv_vlane_vrf u_vrf (
      .clk_i    (clk_i),
      .a_reg_i  (uop.a_reg),
      .b_reg_i  (uop.b_reg),
      .c_reg_i  (uop.c_reg),
      .a_data_o (a_data),
      .b_data_o (b_data),
      .c_data_o (c_data),
      .wr_en_i  (wr_en),
      .wr_reg_i (wr_reg),
      .wr_data_i(wr_data),
      .wr_bits_i(wr_bits),
      .vlsu_ld  (vlsu_ld),
      .vlsu_st  (vlsu_st),
      .vlsu_ix  (vlsu_ix),
      .vxl      (vxl),
      .v0_o     (v0_o)
  );

  // ==========================================================================
  // Save slots
  // ==========================================================================
  // A destination register that is also a source at another layout keeps its
  // old value here, at the destination layout, written by the cross-lane unit
  // before the instruction issues. Micro-ops with merge set fill the bits
  // they leave from it.
  logic [LANE_W-1:0] save_q[SAVE_SLOTS];

  always_ff @(posedge clk_i) begin
    if (save.wr_en) save_q[save.wr_slot] <= save.wr_data;
  end

  // ==========================================================================
  // Stage 1 registers
  // ==========================================================================
  // Micro-op fields kept after issue. The register numbers serve the issue read only.
  typedef struct packed {
    logic [VID_W-1:0]  id;
    logic              last;
    lop_e              op;
    ew_e               sew;
    ow_e               a_w;
    ow_e               d_w;
    logic              b_scalar;
    logic [VREG_W-1:0] d_reg;
    logic [2:0]        a_part;
    logic [2:0]        b_part;
    logic              d_half;
    logic [63:0]       scalar;
    logic [VL_W-1:0]   elem0;
    ew_e               act_w;
    logic [VL_W-1:0]   vl;
    logic [VL_W-1:0]   vstart;
    logic              vm;
    logic              mask_operand;
    logic [1:0]        vxrm;
    logic              merge;
  } issue_t;

  logic                s1_valid_q;
  logic                s1_pass2_q;
  issue_t              s1_uop_q;
  logic   [LANE_W-1:0] s1_a_q;
  logic   [LANE_W-1:0] s1_b_q;
  logic   [LANE_W-1:0] s1_c_q;
  logic   [LANE_W-1:0] s1_v0_q;
  logic                s1_multipass;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_pass2_q <= 1'b0;
    end else if (take) begin
      s1_valid_q <= 1'b1;
      s1_pass2_q <= 1'b0;
    end else if (s1_valid_q && s1_multipass && !s1_pass2_q) begin
      s1_valid_q <= 1'b1;
      s1_pass2_q <= 1'b1;
    end else begin
      s1_valid_q <= 1'b0;
      s1_pass2_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_uop_q <= '{
          id: uop.id,
          last: uop.last,
          op: uop.op,
          sew: uop.sew,
          a_w: uop.a_w,
          d_w: uop.d_w,
          b_scalar: uop.b_scalar,
          d_reg: uop.d_reg,
          a_part: uop.a_part,
          b_part: uop.b_part,
          d_half: uop.d_half,
          scalar: uop.scalar,
          elem0: uop.elem0,
          act_w: uop.act_w,
          vl: uop.vl,
          vstart: uop.vstart,
          vm: uop.vm,
          mask_operand: uop.mask_operand,
          vxrm: uop.vxrm,
          merge: uop.merge
      };
      s1_a_q <= a_data;
      s1_b_q <= b_data;
      s1_c_q <= c_data;
      s1_v0_q <= v0_o;
    end
  end

  // ==========================================================================
  // Stage 1 decode
  // ==========================================================================
  unit_e unit;
  fmt_e  fmt;
  logic  narrow;
  logic  wide_dest;
  logic  mask_logic;
  ew_e   sew;
  ew_e   compute_w;
  ew_e   slot_w;

  assign sew          = s1_uop_q.sew;
  assign unit         = op_unit(s1_uop_q.op);
  assign narrow       = op_narrows(s1_uop_q.op);
  assign wide_dest    = s1_uop_q.d_w == OW_WIDE;
  assign mask_logic   = op_mask_logic(s1_uop_q.op);
  assign compute_w    = (wide_dest || narrow) ? ew_wider(sew) : sew;
  assign slot_w       = (wide_dest && !narrow) ? ew_wider(sew) : sew;
  assign s1_multipass = unit == UNIT_MAC && sew == EW_64 && !wide_dest;

  always_comb begin
    if (mask_logic) begin
      fmt = FMT_WORD;
    end else if (s1_uop_q.d_w == OW_MASK) begin
      fmt = FMT_MASK;
    end else if (narrow) begin
      fmt = FMT_NARROW;
    end else begin
      fmt = FMT_WORD;
    end
  end

  // ==========================================================================
  // Stage 1 operands
  // ==========================================================================
  logic        ext_signed;
  logic [63:0] b_sew;
  logic [63:0] op_a;
  logic [63:0] op_b;

  assign ext_signed = !(s1_uop_q.op inside {LOP_WADDU, LOP_WSUBU});
  assign b_sew      = s1_uop_q.b_scalar ? replicate(s1_uop_q.scalar, sew) : s1_b_q;

  always_comb begin
    op_a = s1_a_q;
    op_b = b_sew;
    if (compute_w != sew) begin
      if (s1_uop_q.a_w != OW_WIDE && !narrow) begin
        op_a = widen_half(s1_uop_q.a_part[0] ? s1_a_q[63:32] : s1_a_q[31:0], sew, ext_signed);
      end
      op_b =
          widen_half(s1_uop_q.b_part[0] ? b_sew[63:32] : b_sew[31:0], sew, ext_signed && !narrow);
    end
  end

  // ==========================================================================
  // Stage 1 active elements
  // ==========================================================================
  // Slot k of the processed word holds element elem0 + 4 k + lane_i at act_w.
  // When act_w names the narrow side of a widening or narrowing uop, the
  // slots are moved onto the destination half afterwards.
  logic signed [POS_W-1:0] low;
  logic signed [POS_W-1:0] high_bound;
  logic        [      6:0] slot_min;
  logic        [      6:0] slot_max;
  logic        [     63:0] in_range;
  logic        [     63:0] v0_slots;
  logic        [     63:0] act_slots;
  logic        [     63:0] slot_active;
  logic        [      7:0] slot_limit;
  logic        [      7:0] active8;
  logic        [      5:0] mask_pos;
  logic        [     63:0] bits_next;
  logic        [      3:0] half_slots;
  logic                    narrow_part;

  function automatic logic [6:0] slot_bound(logic signed [POS_W-1:0] distance);
    logic signed [POS_W-1:0] rounded;
    if (distance <= 0) begin
      return 7'd0;
    end
    rounded = (distance + POS_W'(3)) >>> 2;
    return (rounded > 64) ? 7'd64 : 7'(rounded);
  endfunction

  function automatic logic [63:0] below(logic [6:0] count);
    return (count >= 7'd64) ? '1 : ((64'd1 << count) - 64'd1);
  endfunction

  always_comb begin
    case (sew)
      EW_8:    half_slots = 4'd4;
      EW_16:   half_slots = 4'd2;
      default: half_slots = 4'd1;
    endcase
    narrow_part = (s1_uop_q.a_w == OW_WIDE) ? s1_uop_q.b_part[0] : s1_uop_q.a_part[0];
    low         = POS_W'(s1_uop_q.vstart) - POS_W'(s1_uop_q.elem0) - POS_W'(lane_i);
    high_bound  = POS_W'(s1_uop_q.vl) - POS_W'(s1_uop_q.elem0) - POS_W'(lane_i);
    slot_min    = slot_bound(low);
    slot_max    = slot_bound(high_bound);
    in_range    = below(slot_max) & ~below(slot_min);
    mask_pos    = s1_uop_q.elem0[7:2];
    v0_slots    = s1_uop_q.elem0[8] ? '0 : (s1_v0_q >> mask_pos);
    if (s1_uop_q.vm || s1_uop_q.mask_operand) begin
      act_slots = in_range;
    end else begin
      act_slots = in_range & v0_slots;
    end
    slot_active = act_slots;
    if (!mask_logic && s1_uop_q.act_w != slot_w) begin
      if (narrow && s1_uop_q.act_w == ew_wider(sew) && s1_uop_q.d_half) begin
        slot_active = act_slots << half_slots;
      end else if (wide_dest && s1_uop_q.act_w == sew && narrow_part) begin
        slot_active = act_slots >> half_slots;
      end
    end
  end

  always_comb begin
    case (slot_w)
      EW_8:    slot_limit = 8'hff;
      EW_16:   slot_limit = 8'h0f;
      EW_32:   slot_limit = 8'h03;
      default: slot_limit = 8'h01;
    endcase
    if (fmt == FMT_NARROW) begin
      case (sew)
        EW_8:    slot_limit = s1_uop_q.d_half ? 8'hf0 : 8'h0f;
        EW_16:   slot_limit = s1_uop_q.d_half ? 8'h0c : 8'h03;
        default: slot_limit = s1_uop_q.d_half ? 8'h02 : 8'h01;
      endcase
    end
    active8 = slot_active[7:0] & slot_limit;

    // Mask results carry bit enables, so uops that set bits of one mask
    // register back to back need no read-modify-write through c_reg.
    if (mask_logic) begin
      bits_next = slot_active;
    end else if (fmt == FMT_MASK) begin
      bits_next = 64'(active8) << mask_pos;
    end else begin
      bits_next = spread(active8, slot_w);
    end
  end

  // A merging micro-op writes every bit from its first slot up, the bits it
  // leaves taken from the save slot. Later micro-ops of the same register
  // overwrite their own slots again, and bits past the last one stay filled.
  logic [5:0] fill_from;

  always_comb begin
    case (fmt)
      FMT_MASK:   fill_from = mask_pos;
      FMT_NARROW: fill_from = s1_uop_q.d_half ? 6'd32 : 6'd0;
      default:    fill_from = 6'd0;
    endcase
  end

  // ==========================================================================
  // Execution units
  // ==========================================================================
  logic [63:0] alu_result;
  logic [ 7:0] alu_flag;
  logic [63:0] alu_sum;
  logic [ 7:0] alu_carry;
  logic [63:0] alu_shifted;
  logic [ 7:0] round_half;
  logic [ 7:0] round_sticky;
  logic [63:0] fxp_result;
  logic [ 7:0] fxp_sat;
  logic [63:0] mac_result;
  logic [ 7:0] mac_sat;
  logic        div_start;
  logic        div_busy;
  logic        div_done;
  logic [63:0] div_result;

  jv_vlane_alu u_alu (
      .op_i          (s1_uop_q.op),
      .width_i       (compute_w),
      .a_w_i         (s1_uop_q.a_w),
      .a_part_i      (s1_uop_q.a_part),
      .vm_i          (s1_uop_q.vm),
      .a_i           (op_a),
      .b_i           (op_b),
      .a_raw_i       (s1_a_q),
      .v0_i          (v0_slots[7:0]),
      .index_i       (s1_uop_q.elem0 + VL_W'(lane_i)),
      .result_o      (alu_result),
      .flag_o        (alu_flag),
      .sum_o         (alu_sum),
      .carry_o       (alu_carry),
      .shifted_o     (alu_shifted),
      .round_half_o  (round_half),
      .round_sticky_o(round_sticky)
  );

  jv_vlane_fxp u_fxp (
      .clk_i         (clk_i),
      .op_i          (s1_uop_q.op),
      .width_i       (compute_w),
      .vxrm_i        (s1_uop_q.vxrm),
      .a_i           (op_a),
      .b_i           (op_b),
      .sum_i         (alu_sum),
      .carry_i       (alu_carry),
      .shifted_i     (alu_shifted),
      .round_half_i  (round_half),
      .round_sticky_i(round_sticky),
      .result_o      (fxp_result),
      .sat_o         (fxp_sat)
  );

  jv_vlane_mac u_mac (
      .clk_i   (clk_i),
      .op_i    (s1_uop_q.op),
      .sew_i   (sew),
      .wide_i  (wide_dest),
      .pass2_i (s1_pass2_q),
      .vxrm_i  (s1_uop_q.vxrm),
      .a_half_i(s1_uop_q.a_part[0]),
      .b_half_i(s1_uop_q.b_part[0]),
      .a_i     (s1_a_q),
      .b_i     (b_sew),
      .c_i     (s1_c_q),
      .result_o(mac_result),
      .sat_o   (mac_sat)
  );

  assign div_start = s1_valid_q && unit == UNIT_DIV && !div_busy;

  jv_vlane_div u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (div_start),
      .op_i    (s1_uop_q.op),
      .sew_i   (sew),
      .a_i     (s1_a_q),
      .b_i     (b_sew),
      .busy_o  (div_busy),
      .done_o  (div_done),
      .result_o(div_result)
  );

  // Write-back fields of the divide in progress
  logic [ VID_W-1:0] div_id_q;
  logic              div_last_q;
  logic [VREG_W-1:0] div_reg_q;
  logic [      63:0] div_bits_q;

  always_ff @(posedge clk_i) begin
    if (div_start) begin
      div_id_q   <= s1_uop_q.id;
      div_last_q <= s1_uop_q.last;
      div_reg_q  <= s1_uop_q.d_reg;
      div_bits_q <= bits_next;
    end
  end

  // ==========================================================================
  // Stage 2: format ALU and fixed-point results
  // ==========================================================================
  typedef struct packed {
    logic [VID_W-1:0]  id;
    logic              last;
    logic [VREG_W-1:0] d_reg;
    logic [63:0]       bits;
    logic [7:0]        active;
    unit_e             unit;
    logic              release_hold;
    logic              merge;
    logic [5:0]        fill_from;
  } ctrl_t;

  typedef struct packed {
    fmt_e       fmt;
    ew_e        sew;
    logic       d_half;
    logic [5:0] mask_pos;
  } place_t;

  logic          s2_valid_q;
  ctrl_t         s2_q;
  place_t        s2_place_q;
  logic   [63:0] s2_alu_q;
  logic   [ 7:0] s2_flag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && unit != UNIT_DIV && !(s1_multipass && !s1_pass2_q);
    end
  end

  always_ff @(posedge clk_i) begin
    s2_q.id           <= s1_uop_q.id;
    s2_q.last         <= s1_uop_q.last;
    s2_q.d_reg        <= s1_uop_q.d_reg;
    s2_q.bits         <= bits_next;
    s2_q.active       <= active8;
    s2_q.unit         <= unit;
    s2_q.release_hold <= s1_multipass;
    s2_q.merge        <= s1_uop_q.merge;
    s2_q.fill_from    <= fill_from;
    s2_place_q        <= '{fmt: fmt, sew: sew, d_half: s1_uop_q.d_half, mask_pos: mask_pos};
    s2_alu_q          <= alu_result;
    s2_flag_q         <= alu_flag;
  end

  logic [63:0] s2_word;
  logic [ 7:0] s2_sat;
  logic [63:0] s2_result;
  logic [ 7:0] s2_result_sat;
  logic [31:0] s2_packed;

  assign s2_word   = (s2_q.unit == UNIT_FXP) ? fxp_result : s2_alu_q;
  assign s2_sat    = (s2_q.unit == UNIT_FXP) ? fxp_sat : '0;
  assign s2_packed = pack_half(s2_word, s2_place_q.sew);

  always_comb begin
    case (s2_place_q.fmt)
      FMT_NARROW: begin
        s2_result     = s2_place_q.d_half ? {s2_packed, 32'd0} : {32'd0, s2_packed};
        s2_result_sat = narrow_flags(s2_sat[3:0], s2_place_q.sew, s2_place_q.d_half);
      end
      FMT_MASK: begin
        s2_result     = 64'(s2_flag_q) << s2_place_q.mask_pos;
        s2_result_sat = '0;
      end
      default: begin
        s2_result     = s2_word;
        s2_result_sat = s2_sat;
      end
    endcase
  end

  // ==========================================================================
  // Stage 3: merge the MAC result
  // ==========================================================================
  logic         s3_valid_q;
  ctrl_t        s3_q;
  logic  [63:0] s3_result_q;
  logic  [ 7:0] s3_sat_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_q        <= s2_q;
    s3_result_q <= s2_result;
    s3_sat_q    <= s2_result_sat;
  end

  logic [63:0] s3_result;
  logic [ 7:0] s3_sat;

  assign s3_result = (s3_q.unit == UNIT_MAC) ? mac_result : s3_result_q;
  assign s3_sat    = (s3_q.unit == UNIT_MAC) ? mac_sat : s3_sat_q;

  // ==========================================================================
  // Stage 4: write
  // ==========================================================================
  logic              s4_valid_q;
  logic [ VID_W-1:0] s4_id_q;
  logic              s4_last_q;
  logic [VREG_W-1:0] s4_reg_q;
  logic [      63:0] s4_bits_q;
  logic [      63:0] s4_fill_q;
  logic [      63:0] s4_save_q;
  logic [      63:0] s4_result_q;
  logic              s4_sat_q;
  logic              s4_release_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s4_valid_q   <= 1'b0;
      s4_release_q <= 1'b0;
    end else begin
      s4_valid_q   <= s3_valid_q || div_done;
      s4_release_q <= div_done || (s3_valid_q && s3_q.release_hold);
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_done) begin
      s4_id_q     <= div_id_q;
      s4_last_q   <= div_last_q;
      s4_reg_q    <= div_reg_q;
      s4_bits_q   <= div_bits_q;
      s4_fill_q   <= '0;
      s4_result_q <= div_result;
      s4_sat_q    <= 1'b0;
    end else begin
      s4_id_q     <= s3_q.id;
      s4_last_q   <= s3_q.last;
      s4_reg_q    <= s3_q.d_reg;
      s4_bits_q   <= s3_q.bits;
      s4_fill_q   <= s3_q.merge ? (64'hFFFF_FFFF_FFFF_FFFF << s3_q.fill_from) & ~s3_q.bits : '0;
      s4_result_q <= s3_result;
      s4_sat_q    <= |(s3_sat & s3_q.active);
    end
    s4_save_q <= save_q[s3_q.d_reg[1:0]];
  end

  assign wr_en          = s4_valid_q;
  assign wr_reg         = s4_reg_q;
  assign wr_data        = (s4_result_q & ~s4_fill_q) | (s4_save_q & s4_fill_q);
  assign wr_bits        = s4_bits_q | s4_fill_q;
  assign arith.wb_valid = s4_valid_q;
  assign arith.wb_id    = s4_id_q;
  assign arith.wb_last  = s4_last_q;
  assign arith.vxsat    = s4_valid_q && s4_sat_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (take_long) begin
      hold_q <= 1'b1;
    end else if (s4_valid_q && s4_release_q) begin
      hold_q <= 1'b0;
    end
  end

endmodule
