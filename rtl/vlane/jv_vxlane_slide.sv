// ============================================================================
// jv_vxlane_slide.sv : Register-rate slides and whole-register copies
// ============================================================================

module jv_vxlane_slide
  import jv_vec_pkg::*;
#(
    parameter int unsigned MAX_REGS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Command, held by the cross-lane unit from start to the last output
    input  logic                             start_i,
    input  xop_e                             op_i,
    input  ew_e                              sew_i,
    input  logic [                 3:0]      regs_i,
    input  logic [          VREG_W-1:0]      vs2_i,
    input  logic                             vm_i,
    input  logic [            VL_W-1:0]      vl_i,
    input  logic [            VL_W-1:0]      vstart_i,
    input  logic [            VL_W-1:0]      vlmax_i,
    input  logic [                63:0]      scalar_i,
    input  logic                             copy_i,
    // Gather element, the read data rotated down by pick_byte_i
    input  logic                             pick_i,
    input  logic [                 4:0]      pick_byte_i,
    output logic [                63:0]      pick_o,
    // Mask slot bits of the register named by mask_reg_o
    output logic [$clog2(MAX_REGS)-1:0]      mask_reg_o,
    input  logic [         N_LANES-1:0][7:0] mask_slots_i,

    // Source reads, data in memory order one cycle after the read
    output logic              rd_en_o,
    output logic [VREG_W-1:0] rd_reg_o,
    input  logic [  VLEN-1:0] rd_mem_i,

    // One destination register per cycle, memory order
    output logic                        out_valid_o,
    output logic                        out_last_o,
    output logic [$clog2(MAX_REGS)-1:0] out_reg_o,
    output logic [            VLEN-1:0] out_data_o,
    output logic [           VLENB-1:0] out_be_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned REGIDX_W = $clog2(MAX_REGS);
  localparam int unsigned GROUP_B = MAX_REGS * VLENB;
  localparam int unsigned BYTE_W = $clog2(GROUP_B) + 1;
  localparam int unsigned POS_W = BYTE_W + 2;
  localparam int unsigned SHIFT_W = $clog2(VLENB) + 1;
  localparam int unsigned STEP_W = REGIDX_W + 1;
  localparam int unsigned SRC_W = STEP_W + 2;

  typedef logic signed [POS_W-1:0] pos_t;

  // Bytes below n of a register, n counted from its first byte
  function automatic logic [VLENB-1:0] below(pos_t n);
    if (n <= 0) return '0;
    if (n >= pos_t'(VLENB)) return '1;
    return (VLENB'(1) << n[SHIFT_W-2:0]) - 1'b1;
  endfunction

  function automatic logic [BYTE_W-1:0] clamp_bytes(logic [BYTE_W+3:0] bytes);
    return (bytes > (BYTE_W + 4)'(GROUP_B)) ? BYTE_W'(GROUP_B) : BYTE_W'(bytes);
  endfunction

  // Mask bytes in memory order from the slot bits of one register, in which
  // bit k of lane l is element 4 k + l of the register
  function automatic logic [VLENB-1:0] mask_bytes(logic [N_LANES-1:0][7:0] slots, ew_e w);
    logic        [VLENB-1:0] bytes;
    int unsigned             e;
    for (int b = 0; b < VLENB; b++) begin
      e        = b >> int'(w);
      bytes[b] = slots[e%N_LANES][e/N_LANES];
    end
    return bytes;
  endfunction

  // ==========================================================================
  // Set-up, the cycle after the command is taken
  // ==========================================================================
  logic              down;
  logic [      63:0] offset;
  logic [       8:0] offset_elems;
  logic [BYTE_W-1:0] shift_bytes;
  logic [BYTE_W-1:0] lo_bytes;
  logic [BYTE_W-1:0] hi_bytes;
  logic [BYTE_W-1:0] vlmax_bytes;
  logic [BYTE_W-1:0] ins_lo_bytes;
  logic [BYTE_W-1:0] ins_hi_bytes;
  logic [       8:0] first_elem;
  logic [      63:0] scalar_word;

  assign down = op_i == XOP_SLIDEDOWN || op_i == XOP_SLIDE1DOWN;

  always_comb begin
    if (copy_i) begin
      offset = '0;
    end else if (op_i == XOP_SLIDE1UP || op_i == XOP_SLIDE1DOWN) begin
      offset = 64'd1;
    end else begin
      offset = scalar_i;
    end
    offset_elems = (offset > 64'(GROUP_B)) ? 9'(GROUP_B) : offset[8:0];
    shift_bytes  = clamp_bytes((BYTE_W + 4)'(offset_elems) << int'(sew_i));

    // vslideup leaves the elements below the offset
    first_elem   = 9'(vstart_i);
    if (op_i == XOP_SLIDEUP && offset_elems > first_elem) begin
      first_elem = offset_elems;
    end
    lo_bytes = copy_i ? '0 : clamp_bytes((BYTE_W + 4)'(first_elem) << int'(sew_i));
    hi_bytes = copy_i ? BYTE_W'({regs_i, 5'd0}) : clamp_bytes((BYTE_W + 4)'(vl_i) << int'(sew_i));
    vlmax_bytes = clamp_bytes((BYTE_W + 4)'(vlmax_i) << int'(sew_i));

    // Element written from the scalar operand
    ins_lo_bytes = '0;
    ins_hi_bytes = '0;
    if (op_i == XOP_SLIDE1UP) begin
      ins_hi_bytes = BYTE_W'(1) << int'(sew_i);
    end else if (op_i == XOP_SLIDE1DOWN && vl_i != '0) begin
      ins_hi_bytes = hi_bytes;
      ins_lo_bytes = hi_bytes - (BYTE_W'(1) << int'(sew_i));
    end

    case (sew_i)
      EW_8:    scalar_word = {8{scalar_i[7:0]}};
      EW_16:   scalar_word = {4{scalar_i[15:0]}};
      EW_32:   scalar_word = {2{scalar_i[31:0]}};
      default: scalar_word = scalar_i;
    endcase
  end

  // Derived once per command
  logic               down_q;
  logic               masked_q;
  ew_e                sew_q;
  logic [ STEP_W-1:0] regs_q;
  logic [ STEP_W-1:0] skip_q;
  logic [SHIFT_W-2:0] rotate_q;
  logic [  VLENB-1:0] from_current_q;
  pos_t               lo_q;
  pos_t               hi_q;
  pos_t               zero_q;
  pos_t               ins_lo_q;
  pos_t               ins_hi_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      down_q <= down;
      masked_q <= !copy_i && !vm_i;
      sew_q <= sew_i;
      regs_q <= (regs_i == '0) ? STEP_W'(1) : STEP_W'(regs_i);
      skip_q <= STEP_W'(shift_bytes >> $clog2(VLENB));
      rotate_q <= down ? shift_bytes[SHIFT_W-2:0] : -shift_bytes[SHIFT_W-2:0];
      from_current_q <= ~below(
          down ? pos_t'(VLENB) - pos_t'(shift_bytes[SHIFT_W-2:0]) : pos_t'(shift_bytes[SHIFT_W-2:0])
      );
      lo_q <= pos_t'(lo_bytes);
      hi_q <= pos_t'(hi_bytes);
      zero_q <= down ? pos_t'(vlmax_bytes) - pos_t'(shift_bytes) : pos_t'(GROUP_B);
      ins_lo_q <= pos_t'(ins_lo_bytes);
      ins_hi_q <= pos_t'(ins_hi_bytes);
    end
  end

  // ==========================================================================
  // Read steps
  // ==========================================================================
  // Step s reads the source register that gives the upper bytes of
  // destination s - 1 and the lower bytes of destination s. Sources
  // outside the group read as zero.
  //
  // A copy has no offset, so step s reads source s - 1 whole. It skips the
  // set-up cycle and step 0 and runs step 1 in the start cycle, where no
  // set-up register is valid yet, so its selects are taken as constants.
  logic                     run_q;
  logic                     copy_q;
  logic        [STEP_W-1:0] step_q;
  logic                     copy_start;
  logic                     running;
  logic                     copying;
  logic        [STEP_W-1:0] step;
  logic        [STEP_W-1:0] last_step;
  logic signed [ SRC_W-1:0] src;
  logic                     src_in_group;

  assign copy_start = start_i && copy_i;
  assign running = run_q || copy_start;
  assign copying = copy_start || (run_q && copy_q);
  assign step = copy_start ? STEP_W'(1) : step_q;
  assign last_step = copy_start ? ((regs_i == '0) ? STEP_W'(1) : STEP_W'(regs_i)) : regs_q;

  assign src          = copying ? SRC_W'(step) - SRC_W'(1)
                      : down_q  ? SRC_W'(step_q) + SRC_W'(skip_q)
                                : SRC_W'(step_q) - SRC_W'(skip_q) - SRC_W'(1);
  assign src_in_group = copying || ((src >= 0) && (src < $signed(SRC_W'(regs_q))));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      copy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      run_q  <= !copy_start || step != last_step;
      copy_q <= copy_i;
      step_q <= copy_start ? step + 1'b1 : '0;
    end else if (run_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == regs_q) begin
        run_q <= 1'b0;
      end
    end
  end

  assign rd_en_o  = running && src_in_group;
  assign rd_reg_o = vs2_i + VREG_W'(src);

  // ==========================================================================
  // Byte selects of the destination, one cycle ahead of the data
  // ==========================================================================
  logic [REGIDX_W-1:0] dst;
  pos_t                dst_base;
  logic [   VLENB-1:0] body;
  logic [   VLENB-1:0] active;

  assign dst        = REGIDX_W'(step - 1'b1);
  assign mask_reg_o = dst;
  assign dst_base   = pos_t'({dst, 5'd0});
  assign body       = below(hi_q - dst_base) & ~below(lo_q - dst_base);
  assign active     = masked_q ? mask_bytes(mask_slots_i, sew_q) : '1;

  logic                s1_out_q;
  logic                s1_last_q;
  logic                s1_read_q;
  logic [REGIDX_W-1:0] s1_dst_q;
  logic [   VLENB-1:0] s1_be_q;
  logic [   VLENB-1:0] s1_zero_q;
  logic [   VLENB-1:0] s1_ins_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_out_q  <= 1'b0;
      s1_last_q <= 1'b0;
    end else begin
      s1_out_q  <= running && step != '0;
      s1_last_q <= running && step == last_step;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_read_q <= rd_en_o;
    s1_dst_q  <= dst;
    s1_be_q   <= copying ? '1 : body & active;
    s1_zero_q <= copying ? '0 : ~below(zero_q - dst_base);
    s1_ins_q  <= copying ? '0 : below(ins_hi_q - dst_base) & ~below(ins_lo_q - dst_base);
  end

  // ==========================================================================
  // Byte shift
  // ==========================================================================
  // Each source register is rotated by the offset within its 32 bytes and
  // kept rotated. A destination byte then comes from the current or the
  // previous rotated register, chosen by its position against the offset.
  // A source that was not read still holds old data and is zeroed at the
  // output. prev_q loads in every cycle because only the steps of a run,
  // which are back to back, read it.
  function automatic logic [VLEN-1:0] rotate(logic [VLEN-1:0] value, logic [SHIFT_W-2:0] bytes);
    for (int s = 0; s < SHIFT_W - 1; s++) begin
      if (bytes[s]) value = VLEN'({value, value} >> (8 << s));
    end
    return value;
  endfunction

  logic [ VLEN-1:0] prev_q;
  logic             prev_read_q;
  logic [ VLEN-1:0] rotated;
  logic [ VLEN-1:0] shifted;
  logic [VLENB-1:0] unread;

  assign rotated = rotate(rd_mem_i, pick_i ? pick_byte_i : rotate_q);
  assign pick_o  = rotated[63:0];

  always_ff @(posedge clk_i) begin
    prev_q      <= rotated;
    prev_read_q <= s1_read_q;
  end

  always_comb begin
    for (int b = 0; b < VLENB; b++) begin
      shifted[8*b+:8] = from_current_q[b] ? rotated[8*b+:8] : prev_q[8*b+:8];
      unread[b]       = from_current_q[b] ? !s1_read_q : !prev_read_q;
    end
  end

  always_comb begin
    for (int b = 0; b < VLENB; b++) begin
      if (s1_ins_q[b]) begin
        out_data_o[8*b+:8] = scalar_word[8*(b%8)+:8];
      end else if (s1_zero_q[b] || unread[b]) begin
        out_data_o[8*b+:8] = '0;
      end else begin
        out_data_o[8*b+:8] = shifted[8*b+:8];
      end
    end
  end

  assign out_valid_o = s1_out_q;
  assign out_last_o  = s1_last_q;
  assign out_reg_o   = s1_dst_q;
  assign out_be_o    = s1_be_q;

endmodule
