// ============================================================================
// jv_vxlane_reduce.sv : Register-rate integer reductions
// ============================================================================

module jv_vxlane_reduce
  import jv_vec_pkg::*;
#(
    parameter int unsigned MAX_REGS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Command, held by the cross-lane unit until done
    input logic              start_i,
    input xop_e              op_i,
    input ew_e               sew_i,
    input logic [       3:0] regs_i,
    input logic [VREG_W-1:0] vs2_i,
    input logic              vm_i,
    input logic [  VL_W-1:0] vl_i,
    input logic [      63:0] init_i,

    // Mask slot bits of the register named by mask_reg_o
    output logic [$clog2(MAX_REGS)-1:0] mask_reg_o,
    input logic [N_LANES-1:0][7:0] mask_slots_i,

    // Source reads, data in lane order one cycle after the read
    output logic              rd_en_o,
    output logic [VREG_W-1:0] rd_reg_o,
    input  logic [  VLEN-1:0] rd_data_i,

    output logic        done_o,
    output logic [63:0] result_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned REGIDX_W = $clog2(MAX_REGS);
  localparam int unsigned STEP_W = REGIDX_W + 1;
  localparam int unsigned REM_W = VL_W + 2;
  localparam int unsigned FOLD_STEPS = 5;
  localparam int unsigned FOLD_W = $clog2(FOLD_STEPS);

  typedef logic signed [REM_W-1:0] rem_t;

  // ==========================================================================
  // Operation
  // ==========================================================================
  logic widen;
  logic sum;
  logic signed_op;
  ew_e  dst_w;

  assign widen     = op_i == XOP_WREDSUMU || op_i == XOP_WREDSUM;
  assign sum       = widen || op_i == XOP_REDSUM;
  assign signed_op = op_i inside {XOP_REDMIN, XOP_REDMAX, XOP_WREDSUM};
  assign dst_w     = widen ? ew_e'(sew_i + 1'b1) : sew_i;

  // Byte k is the top byte of its element at width w
  function automatic logic [7:0] top_bytes(ew_e w);
    case (w)
      EW_8:    return 8'hff;
      EW_16:   return 8'haa;
      EW_32:   return 8'h88;
      default: return 8'h80;
    endcase
  endfunction

  // Value that leaves every element unchanged
  function automatic logic [63:0] identity(xop_e op, ew_e w);
    logic [ 7:0] tops;
    logic [63:0] value;
    tops = top_bytes(w);
    for (int k = 0; k < 8; k++) begin
      unique case (op)
        XOP_REDAND, XOP_REDMINU: value[8*k+:8] = 8'hff;
        XOP_REDMIN:              value[8*k+:8] = tops[k] ? 8'h7f : 8'hff;
        XOP_REDMAX:              value[8*k+:8] = tops[k] ? 8'h80 : 8'h00;
        default:                 value[8*k+:8] = 8'h00;
      endcase
    end
    return value;
  endfunction

  // Half a word of width w elements, each extended to twice the width
  function automatic logic [63:0] widen_half(logic [31:0] half, ew_e w, logic sign);
    logic [63:0] value;
    case (w)
      EW_8: begin
        for (int e = 0; e < 4; e++) begin
          value[16*e+:16] = {{8{sign && half[8*e+7]}}, half[8*e+:8]};
        end
      end
      EW_16: begin
        for (int e = 0; e < 2; e++) begin
          value[32*e+:32] = {{16{sign && half[16*e+15]}}, half[16*e+:16]};
        end
      end
      default: value = {{32{sign && half[31]}}, half};
    endcase
    return value;
  endfunction

  // ==========================================================================
  // Lane step
  // ==========================================================================
  // acc op (a + b) for sums, acc op a otherwise, in elements of width w. The
  // three sum operands meet in a carry-save row, so a step holds one 64-bit
  // carry chain. That chain has a gap bit after every byte: it kills the
  // carry at an element boundary for a sum, and sets it for the subtraction
  // of a compare, whose element carry-out it then returns.
  function automatic logic [63:0] step(logic [63:0] acc, logic [63:0] a, logic [63:0] b, xop_e op,
                                       ew_e w, logic is_sum, logic sign);
    logic [ 7:0] tops;
    logic [63:0] save_sum;
    logic [63:0] save_carry;
    logic [63:0] add_a;
    logic [63:0] add_b;
    logic [71:0] wide_a;
    logic [71:0] wide_b;
    logic [71:0] wide_sum;
    logic [ 7:0] less_top;
    logic        less;
    logic [63:0] value;

    tops       = top_bytes(w);
    save_sum   = acc ^ a ^ b;
    save_carry = ((acc & a) | (acc & b) | (a & b)) << 1;
    for (int k = 0; k < 7; k++) begin
      if (tops[k]) save_carry[8*k+8] = 1'b0;
    end
    add_a = is_sum ? save_sum : acc;
    add_b = is_sum ? save_carry : ~a;

    for (int k = 0; k < 8; k++) begin
      wide_a[9*k+:8] = add_a[8*k+:8];
      wide_b[9*k+:8] = add_b[8*k+:8];
      wide_a[9*k+8]  = tops[k] ? !is_sum : 1'b1;
      wide_b[9*k+8]  = tops[k] && !is_sum;
    end
    wide_sum = wide_a + wide_b + 72'(!is_sum);

    for (int k = 0; k < 8; k++) begin
      less_top[k] = !wide_sum[9*k+8] ^ (sign && (acc[8*k+7] ^ a[8*k+7]));
    end

    for (int k = 0; k < 8; k++) begin
      case (w)
        EW_8:    less = less_top[k];
        EW_16:   less = less_top[k|1];
        EW_32:   less = less_top[k|3];
        default: less = less_top[7];
      endcase
      unique case (op)
        XOP_REDAND: value[8*k+:8] = acc[8*k+:8] & a[8*k+:8];
        XOP_REDOR:  value[8*k+:8] = acc[8*k+:8] | a[8*k+:8];
        XOP_REDXOR: value[8*k+:8] = acc[8*k+:8] ^ a[8*k+:8];
        XOP_REDMINU, XOP_REDMIN: value[8*k+:8] = less ? acc[8*k+:8] : a[8*k+:8];
        XOP_REDMAXU, XOP_REDMAX: value[8*k+:8] = less ? a[8*k+:8] : acc[8*k+:8];
        default:    value[8*k+:8] = wide_sum[9*k+:8];
      endcase
    end
    return value;
  endfunction

  // ==========================================================================
  // Reads
  // ==========================================================================
  logic                run_q;
  logic [REGIDX_W-1:0] reg_q;
  logic [  STEP_W-1:0] regs;
  logic                last_read;

  assign regs      = (regs_i == '0) ? STEP_W'(1) : STEP_W'(regs_i);
  assign last_read = STEP_W'(reg_q) + 1'b1 == regs;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      reg_q <= '0;
    end else if (start_i) begin
      run_q <= 1'b1;
      reg_q <= '0;
    end else if (run_q) begin
      reg_q <= reg_q + 1'b1;
      if (last_read) begin
        run_q <= 1'b0;
      end
    end
  end

  assign rd_en_o = run_q;
  assign rd_reg_o = vs2_i + VREG_W'(reg_q);
  assign mask_reg_o = reg_q;

  // Active slots of register r: slot k of lane l holds element r N + 4 k + l
  logic [N_LANES-1:0][7:0] slot_active;
  rem_t                    remaining;

  assign remaining = rem_t'(vl_i) - rem_t'(REM_W'({reg_q, 5'd0}) >> int'(sew_i));

  // Elements of the register below vl, by element index within it
  logic [31:0] in_body;

  always_comb begin
    if (remaining <= 0) begin
      in_body = '0;
    end else if (remaining >= 32) begin
      in_body = '1;
    end else begin
      in_body = (32'd1 << remaining[4:0]) - 1'b1;
    end
  end

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      slot_active[l] = vm_i ? '1 : mask_slots_i[l];
      for (int k = 0; k < 8; k++) begin
        if (!in_body[4*k+l]) slot_active[l][k] = 1'b0;
      end
    end
  end

  logic                    in_valid_q;
  logic                    in_last_q;
  logic [N_LANES-1:0][7:0] in_active_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= run_q;
      in_last_q  <= run_q && last_read;
    end
  end

  always_ff @(posedge clk_i) begin
    in_active_q <= slot_active;
  end

  // ==========================================================================
  // Folding across lanes and within lane 0
  // ==========================================================================
  // Step 0 folds lanes 2 and 3 onto 0 and 1, step 1 lane 1 onto 0, steps 2
  // to 4 the upper half of lane 0 onto its lower half down to the element
  // width.
  logic              fold_q;
  logic [FOLD_W-1:0] fold_step_q;
  logic [FOLD_W-1:0] fold_last;
  logic              done_q;

  assign fold_last = FOLD_W'(3'd4 - 3'(dst_w));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fold_q      <= 1'b0;
      fold_step_q <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= fold_q && fold_step_q == fold_last;
      if (in_valid_q && in_last_q) begin
        fold_q      <= 1'b1;
        fold_step_q <= '0;
      end else if (fold_q) begin
        fold_step_q <= fold_step_q + 1'b1;
        if (fold_step_q == fold_last) begin
          fold_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Accumulators, one word per lane
  // ==========================================================================
  logic [N_LANES-1:0][63:0] acc_q;
  logic [N_LANES-1:0][63:0] operand;
  logic [N_LANES-1:0][63:0] operand_high;
  logic [N_LANES-1:0]       update;
  logic [       63:0]       ident;
  logic [       63:0]       init_field;

  assign ident      = identity(op_i, dst_w);
  assign init_field = (dst_w == EW_64) ? '1 : ((64'd1 << (8 << int'(dst_w))) - 1);

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      logic [63:0] word;
      logic [63:0] keep;
      word = rd_data_i[LANE_W*l+:LANE_W];
      for (int b = 0; b < 8; b++) begin
        keep[8*b+:8] = {8{in_active_q[l][b>>int'(sew_i)]}};
      end
      if (widen) begin
        operand[l]      = widen_half(32'(word & keep), sew_i, signed_op);
        operand_high[l] = widen_half(32'((word & keep) >> 32), sew_i, signed_op);
      end else begin
        operand[l]      = (word & keep) | (ident & ~keep);
        operand_high[l] = '0;
      end
      update[l] = in_valid_q;
    end

    if (fold_q) begin
      operand_high = '0;
      update       = '0;
      unique case (fold_step_q)
        FOLD_W'(0): begin
          operand[0] = acc_q[2];
          operand[1] = acc_q[3];
          update     = 4'b0011;
        end
        FOLD_W'(1): operand[0] = acc_q[1];
        FOLD_W'(2): operand[0] = acc_q[0] >> 32;
        FOLD_W'(3): operand[0] = acc_q[0] >> 16;
        default:    operand[0] = acc_q[0] >> 8;
      endcase
      update[0] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q[0] <= (ident & ~init_field) | (init_i & init_field);
      for (int l = 1; l < N_LANES; l++) begin
        acc_q[l] <= ident;
      end
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        if (update[l]) begin
          acc_q[l] <= step(acc_q[l], operand[l], operand_high[l], op_i, dst_w, sum, signed_op);
        end
      end
    end
  end

  assign done_o   = done_q;
  assign result_o = acc_q[0] & init_field;

endmodule
