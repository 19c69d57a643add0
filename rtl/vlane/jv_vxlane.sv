// ============================================================================
// jv_vxlane.sv : Cross-lane unit for permutes, reductions and masks
// ============================================================================

module jv_vxlane
  import jv_vec_pkg::*;
  import jv_vxlane_layout_pkg::*;
  import jv_vxlane_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    jv_vxl_if.xl   ctrl,
    jv_vrf_if.user vrf,
    jv_vsave_if.xl save,

    input logic [VLEN-1:0] v0_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned MAX_REGS = 8;
  localparam int unsigned GROUP_W = MAX_REGS * VLEN;
  localparam int unsigned GBIT_W = $clog2(GROUP_W);
  localparam int unsigned REGIDX_W = $clog2(MAX_REGS);
  localparam int unsigned CNT_W = 4;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_LOAD   = 3'd1,
    ST_RUN    = 3'd2,
    ST_SLIDE  = 3'd3,
    ST_SAVE   = 3'd4,
    ST_REDUCE = 3'd5,
    ST_FLUSH  = 3'd6,
    ST_DONE   = 3'd7
  } state_e;

  // ==========================================================================
  // Command
  // ==========================================================================
  state_e     state_q;
  // from_w is taken into the widths at decode
  /* verilator lint_off UNUSEDSIGNAL */
  vxl_cmd_t   cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  xl_decode_t dec_q;
  xl_decode_t cmd_dec;

  assign cmd_dec = xl_decode(ctrl.cmd.op, ctrl.cmd.sew, ctrl.cmd.from_w);

  logic copy;
  assign copy = cmd_q.op == XOP_MVNR || cmd_q.op == XOP_RELAYOUT;

  // ==========================================================================
  // Operand buffers, memory byte order
  // ==========================================================================
  // No operation loads both vs2 and vs1, so one buffer holds whichever it
  // loads. It keeps the index register of vrgather.vv and vrgatherei16 in
  // lane order, as read. The output buffer starts from the old destination
  // where the whole register is rewritten.
  logic [    VLEN-1:0] opd_q;
  logic [    VLEN-1:0] mask_q;
  logic [    VLEN-1:0] o_buf_q;
  logic [   VLENB-1:0] o_be_q;
  logic [REGIDX_W-1:0] o_reg_q;

  // ==========================================================================
  // Element loop state
  // ==========================================================================
  logic [    VL_W-1:0] idx_q;
  logic [    VL_W-1:0] end_q;
  logic [    VL_W-1:0] dst_q;
  logic [    VL_W-1:0] acc_q;
  logic                found_q;
  logic                any_active_q;
  logic [   CNT_W-1:0] load_q;
  logic                load_valid_q;
  logic [   CNT_W-1:0] load_slot_q;

  logic                mask_bit;
  logic                active;
  logic                opd_bit;

  // One decode of the element serves both bit selects and the mask-out
  // write. v0 is held in mask layout, so its bits are taken in element
  // order first, which is wiring.
  logic [        15:0] idx_high_hot;
  logic [        15:0] idx_low_hot;
  logic [    VLEN-1:0] idx_hot;
  logic [    VLEN-1:0] mask_elems;

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      idx_high_hot[i] = idx_q[7:4] == 4'(i);
      idx_low_hot[i]  = idx_q[3:0] == 4'(i);
    end
    for (int i = 0; i < VLEN; i++) begin
      idx_hot[i]    = idx_high_hot[i/16] && idx_low_hot[i%16];
      mask_elems[i] = mask_q[(i%N_LANES)*LANE_W+i/N_LANES];
    end
  end

  assign mask_bit = |(mask_elems & idx_hot);
  assign active   = cmd_q.vm || mask_bit;
  assign opd_bit  = |(opd_q & idx_hot);

  // ==========================================================================
  // Gather indices
  // ==========================================================================
  // vrgather.vv and vrgatherei16 keep one vs1 register in the operand
  // buffer and take the index of the next element from it while the current
  // one is written. A new vs1 register costs a read and an extract cycle.
  // Indices are held as VL_W bits and a flag for any bit above them.
  logic                gather_vv;
  logic [      VL_W:0] b_elem_q;
  logic                index_ready_q;
  logic                index_wait;
  logic                index_reg_ok_q;
  logic [REGIDX_W-1:0] index_reg_q;
  logic                index_rd_q;
  logic [REGIDX_W-1:0] index_rd_reg_q;
  logic [    VL_W-1:0] index_elem;
  logic [  GBIT_W-1:0] index_pos;
  logic [REGIDX_W-1:0] index_reg;
  logic [         4:0] index_slot;
  logic [      VL_W:0] index_word;
  logic                index_cached;
  logic                index_read;

  assign gather_vv = cmd_q.op == XOP_RGATHER || cmd_q.op == XOP_RGATHER16;
  assign index_wait = gather_vv && !index_ready_q;
  assign index_elem = index_ready_q ? idx_q + 1'b1 : idx_q;
  assign index_pos = GBIT_W'(index_elem) << (int'(dec_q.b_w) + 3);
  assign index_reg = index_pos[GBIT_W-1:8];
  assign index_slot = 5'(index_pos[7:0] >> (int'(dec_q.b_w) + 3));
  assign index_word = lane_index(opd_q, index_slot, dec_q.b_w);
  assign index_cached = index_reg_ok_q && index_reg_q == index_reg;
  assign index_read = index_wait && !index_cached && !index_rd_q && idx_q < end_q;

  // ==========================================================================
  // Element operations
  // ==========================================================================
  // Gathers and vcompress read the vs2 register of each source element in
  // the element's cycle and take the element from the read data in the next
  // cycle (stage 1), where every permute and viota result is put into the
  // output register.
  logic [    VL_W:0] gather_index;
  logic [  VL_W-1:0] src_index;
  logic              src_in_range;
  logic [GBIT_W-3:0] src_byte;
  logic              perm_write;
  logic [GBIT_W-4:0] perm_dst;
  logic              advance;
  logic              src_read;

  assign gather_index = (cmd_q.op == XOP_RGATHERX) ? {|cmd_q.scalar[63:VL_W], cmd_q.scalar[VL_W-1:0]}
                                                   : b_elem_q;

  always_comb begin
    src_index    = idx_q;
    src_in_range = 1'b1;
    if (cmd_q.op inside {XOP_RGATHER, XOP_RGATHERX, XOP_RGATHER16}) begin
      src_index    = gather_index[VL_W-1:0];
      src_in_range = !gather_index[VL_W] && (gather_index[VL_W-1:0] < cmd_q.vlmax);
    end
  end

  assign src_byte = (GBIT_W - 2)'(src_index) << int'(cmd_q.sew);

  always_comb begin
    perm_dst = (GBIT_W - 3)'(idx_q);
    unique case (cmd_q.op)
      XOP_RGATHER, XOP_RGATHERX, XOP_RGATHER16: begin
        perm_write = active;
      end
      XOP_COMPRESS: begin
        perm_write = opd_bit;
        perm_dst   = (GBIT_W - 3)'(dst_q);
      end
      XOP_IOTA: begin
        perm_write = active;
      end
      default: perm_write = 1'b0;
    endcase
  end

  assign advance  = state_q == ST_RUN && idx_q < end_q && !index_wait;
  assign src_read = advance && dec_q.cls == CL_PERMUTE && perm_write && src_in_range;

  // Stage 1. The element is picked from the read data by the byte rotator
  // of the slide unit, which is idle in this state.
  logic              p1_valid_q;
  logic              p1_read_q;
  logic [       4:0] p1_byte_q;
  logic [GBIT_W-4:0] p1_dst_q;
  logic [  VL_W-1:0] p1_count_q;
  logic [      63:0] p1_pick;
  logic [      63:0] p1_value;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= advance && perm_write && (dec_q.cls == CL_PERMUTE || cmd_q.op == XOP_IOTA);
    end
  end

  always_ff @(posedge clk_i) begin
    p1_read_q  <= src_read;
    p1_byte_q  <= src_byte[4:0];
    p1_dst_q   <= perm_dst;
    p1_count_q <= acc_q;
  end

  always_comb begin
    if (cmd_q.op == XOP_IOTA) begin
      p1_value = 64'(p1_count_q);
    end else if (p1_read_q) begin
      p1_value = truncate(p1_pick, cmd_q.sew);
    end else begin
      p1_value = '0;
    end
  end

  // Destination position of the stage 1 result. A result for another
  // register than the one collected writes that one out in the same cycle.
  logic [  GBIT_W-4:0] dst_pos;
  logic [REGIDX_W-1:0] dst_reg;
  logic [         4:0] dst_byte;
  logic                flush;

  assign dst_pos = p1_dst_q << int'(dec_q.d_w);
  assign dst_reg = dst_pos[GBIT_W-4:5];
  assign dst_byte = dst_pos[4:0];
  assign flush = p1_valid_q && (o_be_q != '0) && (dst_reg != o_reg_q);

  // Bits and bytes of the destination element inside the output register
  // The result is repeated across the register and kept where the byte
  // enables of its element are set, which needs no shifter.
  logic [VLENB-1:0] o_be_field;
  logic [     63:0] p1_repeated;

  assign o_be_field = VLENB'((64'd1 << (1 << int'(dec_q.d_w))) - 1) << dst_byte;

  always_comb begin
    case (dec_q.d_w)
      EW_8:    p1_repeated = {8{p1_value[7:0]}};
      EW_16:   p1_repeated = {4{p1_value[15:0]}};
      EW_32:   p1_repeated = {2{p1_value[31:0]}};
      default: p1_repeated = p1_value;
    endcase
  end

  // Mask-out step (vmsbf, vmsif, vmsof)
  logic mask_out;

  always_comb begin
    unique case (cmd_q.op)
      XOP_MSBF: mask_out = !found_q && !opd_bit;
      XOP_MSIF: mask_out = !found_q;
      default:  mask_out = !found_q && opd_bit;
    endcase
  end

  // ==========================================================================
  // Load order: vs2, vs1, then the old destination, one register each
  // ==========================================================================
  // The lane returns read data one cycle after the read, so each register
  // is stored a cycle after its read is issued.
  logic [ CNT_W-1:0] load_total;
  logic              load_more;
  logic [VREG_W-1:0] load_reg;
  ew_e               load_w;

  assign load_total = dec_q.a_regs + dec_q.b_regs + CNT_W'(dec_q.d_load);
  assign load_more  = load_q < load_total;

  always_comb begin
    if (load_q < dec_q.a_regs) begin
      load_reg = cmd_q.vs2 + VREG_W'(load_q);
    end else if (load_q < dec_q.a_regs + dec_q.b_regs) begin
      load_reg = cmd_q.vs1 + VREG_W'(load_q - dec_q.a_regs);
    end else begin
      load_reg = cmd_q.vd;
    end

    if (load_slot_q < dec_q.a_regs) begin
      load_w = dec_q.a_w;
    end else if (load_slot_q < dec_q.a_regs + dec_q.b_regs) begin
      load_w = dec_q.b_w;
    end else begin
      load_w = dec_q.d_load_w;
    end
  end

  logic [VLEN-1:0] read_mem;
  // An index register is kept in lane order, which is the memory order of
  // 64-bit elements
  ew_e read_w;

  always_comb begin
    if (state_q == ST_LOAD) begin
      read_w = load_w;
    end else if (index_rd_q) begin
      read_w = EW_64;
    end else begin
      read_w = dec_q.a_w;
    end
  end

  assign read_mem = lane_to_mem(vrf.rd_data, read_w);

  // ==========================================================================
  // Mask bits of one source register
  // ==========================================================================
  // Bit k of lane l is the mask of element r N + 4 k + l, for the register r
  // that the slide or reduction unit names, N elements per register.
  logic [REGIDX_W-1:0]      mask_reg;
  logic [REGIDX_W-1:0]      slide_mask_reg;
  logic [REGIDX_W-1:0]      reduce_mask_reg;
  logic [ N_LANES-1:0][7:0] mask_slots;

  assign mask_reg = (state_q == ST_SLIDE) ? slide_mask_reg : reduce_mask_reg;

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      logic [LANE_W-1:0] word;
      word = mask_q[LANE_W*l+:LANE_W];
      unique case (cmd_q.sew)
        EW_8:    mask_slots[l] = word[8*mask_reg+:8];
        EW_16:   mask_slots[l] = 8'(word[4*mask_reg+:4]);
        EW_32:   mask_slots[l] = 8'(word[2*mask_reg+:2]);
        default: mask_slots[l] = 8'(word[{3'd0, mask_reg}]);
      endcase
    end
  end

  // ==========================================================================
  // Slides and whole-register copies
  // ==========================================================================
  logic                slide_start_q;
  logic                slide_rd_en;
  logic [  VREG_W-1:0] slide_rd_reg;
  logic                slide_valid;
  logic                slide_last;
  logic [REGIDX_W-1:0] slide_reg;
  logic [    VLEN-1:0] slide_data;
  logic [   VLENB-1:0] slide_be;
  logic                o_ready_q;
  logic                o_last_q;

  jv_vxlane_slide #(
      .MAX_REGS(MAX_REGS)
  ) u_slide (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (slide_start_q),
      .op_i        (cmd_q.op),
      .sew_i       (cmd_q.sew),
      .regs_i      (cmd_q.regs),
      .vs2_i       (cmd_q.vs2),
      .vm_i        (cmd_q.vm),
      .vl_i        (cmd_q.vl),
      .vstart_i    (cmd_q.vstart),
      .vlmax_i     (cmd_q.vlmax),
      .scalar_i    (cmd_q.scalar),
      .copy_i      (copy),
      .pick_i      (p1_read_q),
      .pick_byte_i (p1_byte_q),
      .pick_o      (p1_pick),
      .mask_reg_o  (slide_mask_reg),
      .mask_slots_i(mask_slots),
      .rd_en_o     (slide_rd_en),
      .rd_reg_o    (slide_rd_reg),
      .rd_mem_i    (read_mem),
      .out_valid_o (slide_valid),
      .out_last_o  (slide_last),
      .out_reg_o   (slide_reg),
      .out_data_o  (slide_data),
      .out_be_o    (slide_be)
  );

  // ==========================================================================
  // Reductions
  // ==========================================================================
  logic              reduce_start_q;
  logic              reduce_rd_en;
  logic [VREG_W-1:0] reduce_rd_reg;
  logic              reduce_done;
  logic [      63:0] reduce_result;

  jv_vxlane_reduce #(
      .MAX_REGS(MAX_REGS)
  ) u_reduce (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (reduce_start_q),
      .op_i        (cmd_q.op),
      .sew_i       (cmd_q.sew),
      .regs_i      (cmd_q.regs),
      .vs2_i       (cmd_q.vs2),
      .vm_i        (cmd_q.vm),
      .vl_i        (cmd_q.vl),
      .init_i      (opd_q[63:0]),
      .mask_reg_o  (reduce_mask_reg),
      .mask_slots_i(mask_slots),
      .rd_en_o     (reduce_rd_en),
      .rd_reg_o    (reduce_rd_reg),
      .rd_data_i   (vrf.rd_data),
      .done_o      (reduce_done),
      .result_o    (reduce_result)
  );

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  logic [VL_W-1:0] run_start;
  logic            accept;

  assign run_start = (dec_q.cls == CL_PERMUTE && cmd_q.op != XOP_COMPRESS) ? cmd_q.vstart : '0;
  assign accept    = (state_q == ST_IDLE) && ctrl.cmd_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      cmd_q          <= '0;
      dec_q          <= '0;
      idx_q          <= '0;
      end_q          <= '0;
      dst_q          <= '0;
      acc_q          <= '0;
      found_q        <= 1'b0;
      any_active_q   <= 1'b0;
      index_ready_q  <= 1'b0;
      index_reg_ok_q <= 1'b0;
      index_reg_q    <= '0;
      index_rd_q     <= 1'b0;
      index_rd_reg_q <= '0;
      load_q         <= '0;
      load_valid_q   <= 1'b0;
      load_slot_q    <= '0;
      slide_start_q  <= 1'b0;
      reduce_start_q <= 1'b0;
      o_ready_q      <= 1'b0;
      o_last_q       <= 1'b0;
      o_be_q         <= '0;
      o_reg_q        <= '0;
    end else begin
      slide_start_q  <= accept && cmd_dec.cls == CL_SLIDE;
      reduce_start_q <= 1'b0;
      load_valid_q   <= (state_q == ST_LOAD) && load_more;
      load_slot_q    <= load_q;
      o_ready_q      <= 1'b0;

      // A gather index register arrives a cycle after its read
      index_rd_q     <= index_read && state_q == ST_RUN;
      if (index_read) begin
        index_rd_reg_q <= index_reg;
      end
      if (index_rd_q) begin
        index_reg_ok_q <= 1'b1;
        index_reg_q    <= index_rd_reg_q;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (ctrl.cmd_valid) begin
            cmd_q          <= ctrl.cmd;
            dec_q          <= cmd_dec;
            load_q         <= '0;
            o_be_q         <= '0;
            o_reg_q        <= '0;
            found_q        <= 1'b0;
            any_active_q   <= 1'b0;
            index_ready_q  <= 1'b0;
            index_reg_ok_q <= 1'b0;
            dst_q          <= '0;
            acc_q          <= '0;
            state_q        <= (cmd_dec.cls == CL_SLIDE) ? ST_SLIDE : ST_LOAD;
          end
        end

        // The last register is stored at the end of the cycle that leaves
        ST_LOAD: begin
          if (load_more) begin
            load_q <= load_q + 1'b1;
          end else begin
            idx_q <= run_start;
            end_q <= cmd_q.vl;
            unique case (dec_q.cls)
              CL_SCALAR: state_q <= ST_FLUSH;
              CL_REDUCE: begin
                state_q        <= ST_REDUCE;
                reduce_start_q <= 1'b1;
              end
              default:   state_q <= ST_RUN;
            endcase
          end
        end

        ST_RUN: begin
          if (idx_q >= end_q) begin
            if (!p1_valid_q) begin
              state_q <= ST_FLUSH;
            end
          end else if (index_wait) begin
            if (index_cached) begin
              index_ready_q <= 1'b1;
            end
          end else begin
            idx_q         <= idx_q + 1'b1;
            index_ready_q <= gather_vv && index_cached;
            unique case (dec_q.cls)
              CL_PERMUTE, CL_MASKSCAN: begin
                if (cmd_q.op == XOP_COMPRESS && perm_write) begin
                  dst_q <= dst_q + 1'b1;
                end
                if (cmd_q.op == XOP_IOTA) begin
                  if (active) begin
                    acc_q <= acc_q + VL_W'(opd_bit);
                  end
                end else if (cmd_q.op == XOP_CPOP) begin
                  acc_q <= acc_q + VL_W'(active && opd_bit);
                end else if (cmd_q.op == XOP_FIRST) begin
                  if (active && opd_bit && !found_q) begin
                    found_q <= 1'b1;
                    acc_q   <= idx_q;
                  end
                end
              end
              CL_MASKOUT: begin
                if (active) begin
                  any_active_q <= 1'b1;
                  found_q      <= found_q || opd_bit;
                end
              end
              default: begin
              end
            endcase
          end

          if (p1_valid_q) begin
            o_reg_q <= dst_reg;
            o_be_q  <= (flush ? '0 : o_be_q) | o_be_field;
          end
        end

        // One destination register per cycle from the slide unit, written
        // in the next cycle
        ST_SLIDE: begin
          if (slide_valid) begin
            o_ready_q <= 1'b1;
            o_last_q  <= slide_last;
            o_reg_q   <= slide_reg;
            o_be_q    <= slide_be;
          end
          if (o_ready_q && o_last_q) begin
            state_q <= cmd_q.save ? ST_SAVE : ST_DONE;
          end
        end

        // The save slot is written in the cycle of completion
        ST_SAVE: begin
          state_q <= ST_IDLE;
        end

        ST_REDUCE: begin
          if (reduce_done) begin
            state_q <= ST_FLUSH;
          end
        end

        ST_FLUSH: begin
          state_q <= ST_DONE;
        end

        ST_DONE: begin
          state_q <= ST_IDLE;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Buffers, not reset
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (load_valid_q) begin
      if (load_slot_q < dec_q.a_regs + dec_q.b_regs) begin
        opd_q <= read_mem;
      end else begin
        o_buf_q <= read_mem;
      end
    end

    if (index_rd_q) begin
      opd_q <= read_mem;
    end

    if (accept) begin
      mask_q <= v0_i;
    end

    if (state_q == ST_RUN && index_wait && index_cached) begin
      b_elem_q <= index_word;
    end

    if (advance) begin
      if (dec_q.cls == CL_MASKOUT && active) begin
        for (int i = 0; i < VLEN; i++) begin
          if (idx_hot[i]) o_buf_q[i] <= mask_out;
        end
      end
      if (gather_vv && index_cached) begin
        b_elem_q <= index_word;
      end
    end

    if (p1_valid_q) begin
      for (int b = 0; b < VLENB; b++) begin
        if (o_be_field[b]) o_buf_q[8*b+:8] <= p1_repeated[8*(b%8)+:8];
      end
    end

    if (state_q == ST_SLIDE && slide_valid) begin
      o_buf_q <= slide_data;
    end
  end

  // ==========================================================================
  // VRF port
  // ==========================================================================
  logic             final_write;
  logic             final_scalar;
  logic [VLENB-1:0] final_be;
  logic             scalar_write;
  logic [     63:0] scalar_value;
  logic [     63:0] scalar_field;
  logic [     63:0] scalar_word;

  // Element 0 of vd from a reduction or vmv.s.x
  assign scalar_write = (cmd_q.op == XOP_MV_SX) ? (cmd_q.vstart < cmd_q.vl)
                      : (dec_q.cls == CL_REDUCE) && (cmd_q.vl != '0);
  assign scalar_value = (cmd_q.op == XOP_MV_SX) ? truncate(cmd_q.scalar, dec_q.d_w) : reduce_result;
  assign scalar_field = truncate('1, dec_q.d_w);
  assign scalar_word = (o_buf_q[63:0] & ~scalar_field) | (scalar_value & scalar_field);

  always_comb begin
    final_write  = (o_be_q != '0);
    final_scalar = 1'b0;
    final_be     = o_be_q;
    // A mask result with no active element is not written, as in Spike
    if (dec_q.cls == CL_MASKOUT) begin
      final_write = any_active_q;
      final_be    = '1;
    end else if (dec_q.cls == CL_REDUCE || cmd_q.op == XOP_MV_SX) begin
      final_write  = scalar_write;
      final_scalar = 1'b1;
      final_be     = '1;
    end
  end

  // One layout conversion serves every write and the save slot
  ew_e              write_w;
  logic [     63:0] write_low;
  logic [ VLEN-1:0] write_mem;
  logic [VLENB-1:0] write_be;
  logic [ VLEN-1:0] write_lane;

  assign write_w    = (state_q == ST_SAVE) ? cmd_q.save_w : dec_q.d_w;
  assign write_low  = (state_q == ST_FLUSH && final_scalar) ? scalar_word : o_buf_q[63:0];
  assign write_mem  = {o_buf_q[VLEN-1:64], write_low};
  assign write_be   = (state_q == ST_FLUSH) ? final_be : o_be_q;
  assign write_lane = mem_to_lane(write_mem, write_w);

  always_comb begin
    vrf.rd_en   = 1'b0;
    vrf.rd_reg  = '0;
    vrf.wr_en   = 1'b0;
    vrf.wr_reg  = cmd_q.vd + VREG_W'(o_reg_q);
    vrf.wr_data = write_lane;
    vrf.wr_be   = be_to_lane(write_be, dec_q.d_w);

    unique case (state_q)
      ST_LOAD: begin
        vrf.rd_en  = load_more;
        vrf.rd_reg = load_reg;
      end
      ST_RUN: begin
        vrf.rd_en = index_read || src_read;
        vrf.rd_reg = index_read ? cmd_q.vs1 + VREG_W'(index_reg)
                                : cmd_q.vs2 + VREG_W'(src_byte >> 5);
        vrf.wr_en = flush;
      end
      ST_SLIDE: begin
        vrf.rd_en  = slide_rd_en;
        vrf.rd_reg = slide_rd_reg;
        vrf.wr_en  = o_ready_q && o_be_q != '0;
      end
      ST_REDUCE: begin
        vrf.rd_en  = reduce_rd_en;
        vrf.rd_reg = reduce_rd_reg;
      end
      ST_FLUSH: begin
        vrf.wr_en = final_write;
        if (!(dec_q.cls == CL_PERMUTE || cmd_q.op == XOP_IOTA)) begin
          vrf.wr_reg = cmd_q.vd;
        end
      end
      default: begin
      end
    endcase
  end

  // A relayout with save also hands the register to the lanes' save slot at
  // the layout of the instruction's destination
  assign save.wr_en   = (state_q == ST_SAVE);
  assign save.wr_slot = cmd_q.vs2[1:0];
  assign save.wr_data = write_lane;

  // ==========================================================================
  // Completion
  // ==========================================================================
  logic [63:0] xres;

  always_comb begin
    unique case (cmd_q.op)
      XOP_MV_XS: xres = sign_extend(opd_q[63:0], cmd_q.sew);
      XOP_FIRST: xres = found_q ? 64'(acc_q) : '1;
      default:   xres = 64'(acc_q);
    endcase
  end

  assign ctrl.cmd_ready = (state_q == ST_IDLE);
  assign ctrl.done_valid = (state_q == ST_DONE) || (state_q == ST_SAVE);
  assign ctrl.done_id = cmd_q.id;
  assign ctrl.xres_valid = (state_q == ST_DONE) &&
                           (cmd_q.op == XOP_MV_XS || cmd_q.op == XOP_CPOP ||
                            cmd_q.op == XOP_FIRST);
  assign ctrl.xres = xres;

endmodule
