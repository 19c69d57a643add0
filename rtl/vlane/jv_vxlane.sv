// ============================================================================
// jv_vxlane.sv : Cross-lane unit for permutes, reductions and masks
// ============================================================================

module jv_vxlane
  import jv_vec_pkg::*;
  import jv_vxlane_layout_pkg::*;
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
    ST_IDLE  = 3'd0,
    ST_COPY  = 3'd1,
    ST_LOAD  = 3'd2,
    ST_RUN   = 3'd3,
    ST_FLUSH = 3'd4,
    ST_DONE  = 3'd5
  } state_e;

  // Operation classes
  typedef enum logic [2:0] {
    CL_PERMUTE  = 3'd0,
    CL_REDUCE   = 3'd1,
    CL_MASKSCAN = 3'd2,
    CL_MASKOUT  = 3'd3,
    CL_SCALAR   = 3'd4,
    CL_COPY     = 3'd5
  } class_e;

  // ==========================================================================
  // Command decode
  // ==========================================================================
  state_e               state_q;
  vxl_cmd_t             cmd_q;
  class_e               class_q;
  ew_e                  a_w_q;
  ew_e                  b_w_q;
  ew_e                  d_w_q;
  logic     [CNT_W-1:0] a_regs_q;
  logic     [CNT_W-1:0] b_regs_q;
  logic                 d_load_q;
  ew_e                  d_load_w_q;

  class_e               cmd_class;
  ew_e                  cmd_a_w;
  ew_e                  cmd_b_w;
  ew_e                  cmd_d_w;
  logic     [CNT_W-1:0] cmd_a_regs;
  logic     [CNT_W-1:0] cmd_b_regs;
  logic                 cmd_d_load;
  ew_e                  cmd_d_load_w;

  function automatic ew_e wider(ew_e w);
    case (w)
      EW_8:    return EW_16;
      EW_16:   return EW_32;
      default: return EW_64;
    endcase
  endfunction

  always_comb begin
    cmd_class  = CL_PERMUTE;
    cmd_a_w    = ctrl.cmd.sew;
    cmd_b_w    = ctrl.cmd.sew;
    cmd_d_w    = ctrl.cmd.sew;
    cmd_a_regs = ctrl.cmd.regs;
    cmd_b_regs = '0;
    cmd_d_load = 1'b0;

    unique case (ctrl.cmd.op)
      XOP_SLIDEUP, XOP_SLIDEDOWN, XOP_SLIDE1UP, XOP_SLIDE1DOWN, XOP_RGATHERX: begin
        cmd_class = CL_PERMUTE;
      end
      XOP_RGATHER: begin
        cmd_class = CL_PERMUTE;
      end
      XOP_RGATHER16: begin
        cmd_b_w = EW_16;
      end
      XOP_COMPRESS: begin
        cmd_b_w    = EW_1;
        cmd_b_regs = 4'd1;
      end
      XOP_REDSUM, XOP_REDAND, XOP_REDOR, XOP_REDXOR, XOP_REDMINU, XOP_REDMIN, XOP_REDMAXU,
      XOP_REDMAX: begin
        cmd_class  = CL_REDUCE;
        cmd_b_regs = 4'd1;
        cmd_d_load = 1'b1;
      end
      XOP_WREDSUMU, XOP_WREDSUM: begin
        cmd_class  = CL_REDUCE;
        cmd_b_w    = wider(ctrl.cmd.sew);
        cmd_d_w    = wider(ctrl.cmd.sew);
        cmd_b_regs = 4'd1;
        cmd_d_load = 1'b1;
      end
      XOP_MV_XS: begin
        cmd_class  = CL_SCALAR;
        cmd_a_regs = 4'd1;
      end
      XOP_MV_SX: begin
        cmd_class  = CL_SCALAR;
        cmd_a_regs = '0;
        cmd_d_load = 1'b1;
      end
      XOP_CPOP, XOP_FIRST: begin
        cmd_class  = CL_MASKSCAN;
        cmd_a_w    = EW_1;
        cmd_a_regs = 4'd1;
      end
      XOP_MSBF, XOP_MSIF, XOP_MSOF: begin
        cmd_class  = CL_MASKOUT;
        cmd_a_w    = EW_1;
        cmd_d_w    = EW_1;
        cmd_a_regs = 4'd1;
        cmd_d_load = 1'b1;
      end
      XOP_IOTA: begin
        cmd_class  = CL_MASKSCAN;
        cmd_a_w    = EW_1;
        cmd_a_regs = 4'd1;
      end
      XOP_MVNR, XOP_RELAYOUT: begin
        cmd_class = CL_COPY;
        cmd_a_w   = ctrl.cmd.from_w;
      end
      default: begin
        cmd_class = CL_PERMUTE;
      end
    endcase
  end

  // Element 0 writers rewrite the whole destination, so the old value is read
  // in the layout the register holds now (from_w) and written back at d_w
  assign cmd_d_load_w = (cmd_class == CL_MASKOUT) ? cmd_d_w : ctrl.cmd.from_w;

  // ==========================================================================
  // Operand buffers, memory byte order
  // ==========================================================================
  logic [MAX_REGS-1:0][VLEN-1:0] a_buf_q;
  logic [    VLEN-1:0]           b_buf_q;
  logic [    VLEN-1:0]           mask_q;
  logic [    VLEN-1:0]           d_buf_q;
  logic [    VLEN-1:0]           o_buf_q;
  logic [   VLENB-1:0]           o_be_q;
  logic [REGIDX_W-1:0]           o_reg_q;

  logic [ GROUP_W-1:0]           a_flat;
  assign a_flat = a_buf_q;

  // Element idx of a group at width w, zero-extended
  function automatic logic [63:0] group_elem(logic [GROUP_W-1:0] group, logic [VL_W-1:0] idx,
                                             ew_e w);
    logic [GBIT_W-1:0] pos;
    logic [      63:0] word;
    logic [      63:0] value;
    pos   = GBIT_W'(idx) << (int'(w) + 3);
    word  = group[{pos[GBIT_W-1:6], 6'd0}+:64];
    value = word >> pos[5:0];
    case (w)
      EW_8:    value = {56'd0, value[7:0]};
      EW_16:   value = {48'd0, value[15:0]};
      EW_32:   value = {32'd0, value[31:0]};
      default: value = value;
    endcase
    return value;
  endfunction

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

  // ==========================================================================
  // Element loop state
  // ==========================================================================
  logic [ VL_W-1:0] idx_q;
  logic [ VL_W-1:0] end_q;
  logic [ VL_W-1:0] dst_q;
  logic [     63:0] acc_q;
  logic             found_q;
  logic             any_active_q;
  logic [CNT_W-1:0] load_q;
  logic [CNT_W-1:0] copy_rd_q;
  logic             copy_valid_q;
  logic [CNT_W-1:0] copy_wr_q;
  logic [ VLEN-1:0] copy_data_q;
  logic             save_phase_q;

  logic             mask_bit;
  logic             active;
  logic             src_bit;
  logic [     63:0] offset;
  logic             offset_big;

  assign mask_bit   = mask_q[{idx_q[1:0], idx_q[7:2]}];
  assign active     = cmd_q.vm || mask_bit;
  assign src_bit    = a_buf_q[0][idx_q[7:0]];
  assign offset     = cmd_q.scalar;
  assign offset_big = (offset[63:VL_W] != '0);

  // One read of each buffer per cycle. The vs2 index depends on the
  // operation, the vs1 element is always the current one.
  logic [      63:0] b_elem_q;
  logic              index_ready_q;
  logic              index_wait;
  logic [GBIT_W-1:0] index_pos;
  logic [      63:0] index_word;
  logic [       4:0] index_slot;

  // vrgather.vv and vrgatherei16 read their index from the VRF one cycle
  // ahead of the element, which keeps the vs1 group out of the buffers
  assign index_wait = (cmd_q.op == XOP_RGATHER || cmd_q.op == XOP_RGATHER16) && !index_ready_q;
  assign index_pos = GBIT_W'(idx_q) << (int'(b_w_q) + 3);
  assign index_slot = 5'(index_pos[7:0] >> (int'(b_w_q) + 3));
  assign index_word = vrf.rd_data[{index_slot[1:0], 6'd0}+:64] >> ({3'd0, index_slot[4:2]} << (int'(b_w_q) + 3));
  logic [    63:0] gather_index;
  logic [  VL_W:0] down_index;
  logic [VL_W-1:0] a_index;
  logic            a_in_range;
  logic [    63:0] a_elem;

  assign gather_index = (cmd_q.op == XOP_RGATHERX) ? cmd_q.scalar : b_elem_q;
  assign down_index   = {1'b0, idx_q} + {1'b0, VL_W'(offset)};

  always_comb begin
    a_index    = idx_q;
    a_in_range = 1'b1;
    unique case (cmd_q.op)
      XOP_SLIDEUP:    a_index = idx_q - VL_W'(offset);
      XOP_SLIDE1UP:   a_index = idx_q - 1'b1;
      XOP_SLIDE1DOWN: a_index = idx_q + 1'b1;
      XOP_SLIDEDOWN: begin
        a_index    = down_index[VL_W-1:0];
        a_in_range = !offset_big && (down_index < {1'b0, cmd_q.vlmax});
      end
      XOP_RGATHER, XOP_RGATHERX, XOP_RGATHER16: begin
        a_index    = gather_index[VL_W-1:0];
        a_in_range = (gather_index < 64'(cmd_q.vlmax));
      end
      default:        a_index = idx_q;
    endcase
  end

  assign a_elem = a_in_range ? group_elem(a_flat, a_index, cmd_q.sew) : '0;

  // Permute result and whether the destination element is written
  logic [    63:0] perm_value;
  logic            perm_write;
  logic [VL_W-1:0] perm_dst;
  logic            scalar_slot;

  assign scalar_slot = (cmd_q.op == XOP_SLIDE1UP && idx_q == '0) ||
                       (cmd_q.op == XOP_SLIDE1DOWN && idx_q == cmd_q.vl - 1'b1);

  always_comb begin
    perm_dst   = idx_q;
    perm_value = scalar_slot ? truncate(cmd_q.scalar, cmd_q.sew) : a_elem;
    unique case (cmd_q.op)
      XOP_SLIDEUP, XOP_SLIDEDOWN, XOP_SLIDE1UP, XOP_SLIDE1DOWN, XOP_RGATHER, XOP_RGATHERX,
      XOP_RGATHER16: begin
        perm_write = active;
      end
      XOP_COMPRESS: begin
        perm_write = b_buf_q[idx_q[7:0]];
        perm_dst   = dst_q;
      end
      XOP_IOTA: begin
        perm_write = active;
        perm_value = acc_q;
      end
      default: perm_write = 1'b0;
    endcase
  end

  // Destination position of the permute result
  logic [  GBIT_W-1:0] dst_pos;
  logic [REGIDX_W-1:0] dst_reg;
  logic [         7:0] dst_bit;
  logic                need_flush;

  assign dst_pos    = GBIT_W'(perm_dst) << (int'(d_w_q) + 3);
  assign dst_reg    = dst_pos[GBIT_W-1:8];
  assign dst_bit    = dst_pos[7:0];
  assign need_flush = perm_write && (o_be_q != '0) && (dst_reg != o_reg_q);

  // Bits and bytes of the destination element inside the output register
  logic [ VLEN-1:0] o_field;
  logic [VLENB-1:0] o_be_field;

  assign o_field    = VLEN'(truncate('1, d_w_q)) << dst_bit;
  assign o_be_field = VLENB'((64'd1 << (1 << int'(d_w_q))) - 1) << dst_bit[7:3];

  // Reduction step
  logic [63:0] red_elem;
  logic [63:0] red_next;
  logic        red_less_s;
  logic        red_less_u;

  always_comb begin
    red_elem = a_elem;
    if (cmd_q.op == XOP_WREDSUM) begin
      red_elem = sign_extend(red_elem, cmd_q.sew);
    end
    red_less_s = $signed(sign_extend(red_elem, d_w_q)) < $signed(sign_extend(acc_q, d_w_q));
    red_less_u = truncate(red_elem, d_w_q) < truncate(acc_q, d_w_q);

    unique case (cmd_q.op)
      XOP_REDAND:  red_next = acc_q & red_elem;
      XOP_REDOR:   red_next = acc_q | red_elem;
      XOP_REDXOR:  red_next = acc_q ^ red_elem;
      XOP_REDMINU: red_next = red_less_u ? red_elem : acc_q;
      XOP_REDMIN:  red_next = red_less_s ? red_elem : acc_q;
      XOP_REDMAXU: red_next = red_less_u ? acc_q : red_elem;
      XOP_REDMAX:  red_next = red_less_s ? acc_q : red_elem;
      default:     red_next = acc_q + red_elem;
    endcase
    red_next = truncate(red_next, d_w_q);
  end

  // Mask-out step (vmsbf, vmsif, vmsof)
  logic mask_out;

  always_comb begin
    unique case (cmd_q.op)
      XOP_MSBF: mask_out = !found_q && !src_bit;
      XOP_MSIF: mask_out = !found_q;
      default:  mask_out = !found_q && src_bit;
    endcase
  end

  // ==========================================================================
  // Load order: vs2 group, then vs1 group, then the mask destination
  // ==========================================================================
  logic [ CNT_W-1:0] load_total;
  logic [VREG_W-1:0] load_reg;
  ew_e               load_w;
  logic [  VLEN-1:0] load_mem;

  assign load_total = a_regs_q + b_regs_q + CNT_W'(d_load_q);

  always_comb begin
    if (load_q < a_regs_q) begin
      load_reg = cmd_q.vs2 + VREG_W'(load_q);
      load_w   = a_w_q;
    end else if (load_q < a_regs_q + b_regs_q) begin
      load_reg = cmd_q.vs1 + VREG_W'(load_q - a_regs_q);
      load_w   = b_w_q;
    end else begin
      load_reg = cmd_q.vd;
      load_w   = d_load_w_q;
    end
  end

  assign load_mem = lane_to_mem(vrf.rd_data, load_w);

  logic [VLEN-1:0] copy_mem;
  assign copy_mem = lane_to_mem(vrf.rd_data, cmd_q.from_w);

  // The save slot is written in the cycle after the register, through the
  // same layout conversion
  ew_e             copy_w;
  logic [VLEN-1:0] copy_lane;

  always_comb begin
    if (save_phase_q) copy_w = cmd_q.save_w;
    else if (cmd_q.op == XOP_MVNR) copy_w = cmd_q.from_w;
    else copy_w = cmd_q.sew;
  end

  assign copy_lane = mem_to_lane(copy_data_q, copy_w);

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  logic [VL_W-1:0] run_start;
  logic [VL_W-1:0] slide_start;

  always_comb begin
    slide_start = cmd_q.vstart;
    if (cmd_q.op == XOP_SLIDEUP && (offset_big || VL_W'(offset) > cmd_q.vstart)) begin
      slide_start = (offset_big || VL_W'(offset) > cmd_q.vl) ? cmd_q.vl : VL_W'(offset);
    end
    run_start = (class_q == CL_PERMUTE && cmd_q.op != XOP_COMPRESS) ? slide_start : '0;
  end

  logic copy_rd_more;
  assign copy_rd_more = (copy_rd_q < cmd_q.regs);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      cmd_q         <= '0;
      class_q       <= CL_PERMUTE;
      a_w_q         <= EW_8;
      b_w_q         <= EW_8;
      d_w_q         <= EW_8;
      a_regs_q      <= '0;
      b_regs_q      <= '0;
      d_load_q      <= 1'b0;
      d_load_w_q    <= EW_8;
      idx_q         <= '0;
      end_q         <= '0;
      dst_q         <= '0;
      acc_q         <= '0;
      found_q       <= 1'b0;
      any_active_q  <= 1'b0;
      index_ready_q <= 1'b0;
      load_q        <= '0;
      copy_rd_q     <= '0;
      copy_wr_q     <= '0;
      copy_valid_q  <= 1'b0;
      save_phase_q  <= 1'b0;
      o_be_q        <= '0;
      o_reg_q       <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (ctrl.cmd_valid) begin
            cmd_q         <= ctrl.cmd;
            class_q       <= cmd_class;
            a_w_q         <= cmd_a_w;
            b_w_q         <= cmd_b_w;
            d_w_q         <= cmd_d_w;
            a_regs_q      <= cmd_a_regs;
            b_regs_q      <= cmd_b_regs;
            d_load_q      <= cmd_d_load;
            d_load_w_q    <= cmd_d_load_w;
            load_q        <= '0;
            copy_rd_q     <= '0;
            copy_wr_q     <= '0;
            copy_valid_q  <= 1'b0;
            o_be_q        <= '0;
            o_reg_q       <= '0;
            found_q       <= 1'b0;
            any_active_q  <= 1'b0;
            index_ready_q <= 1'b0;
            dst_q         <= '0;
            acc_q         <= '0;
            state_q       <= (cmd_class == CL_COPY) ? ST_COPY : ST_LOAD;
          end
        end

        // Whole registers, one per cycle, read and written a cycle apart
        ST_COPY: begin
          copy_valid_q <= copy_rd_more;
          save_phase_q <= copy_valid_q && cmd_q.save;
          if (copy_rd_more) begin
            copy_rd_q <= copy_rd_q + 1'b1;
          end
          if (copy_valid_q) begin
            copy_wr_q <= copy_wr_q + 1'b1;
          end
          if (!copy_rd_more && !copy_valid_q && !save_phase_q) begin
            state_q <= ST_DONE;
          end
        end

        ST_LOAD: begin
          if (load_q < load_total) begin
            load_q <= load_q + 1'b1;
          end else begin
            idx_q   <= run_start;
            end_q   <= cmd_q.vl;
            acc_q   <= (class_q == CL_REDUCE) ? truncate(b_buf_q[63:0], d_w_q) : '0;
            state_q <= (class_q == CL_SCALAR) ? ST_FLUSH : ST_RUN;
          end
        end

        ST_RUN: begin
          if (idx_q >= end_q) begin
            state_q <= ST_FLUSH;
          end else if (index_wait) begin
            index_ready_q <= 1'b1;
          end else if (need_flush) begin
            o_be_q  <= '0;
            o_reg_q <= dst_reg;
          end else begin
            idx_q         <= idx_q + 1'b1;
            index_ready_q <= 1'b0;
            unique case (class_q)
              CL_PERMUTE, CL_MASKSCAN: begin
                if (class_q == CL_PERMUTE && perm_write) begin
                  o_reg_q <= dst_reg;
                  o_be_q  <= o_be_q | o_be_field;
                end
                if (cmd_q.op == XOP_COMPRESS && perm_write) begin
                  dst_q <= dst_q + 1'b1;
                end
                if (cmd_q.op == XOP_IOTA) begin
                  if (active) begin
                    o_reg_q <= dst_reg;
                    o_be_q  <= o_be_q | o_be_field;
                    acc_q   <= acc_q + 64'(src_bit);
                  end
                end else if (cmd_q.op == XOP_CPOP) begin
                  acc_q <= acc_q + 64'(active && src_bit);
                end else if (cmd_q.op == XOP_FIRST) begin
                  if (active && src_bit && !found_q) begin
                    found_q <= 1'b1;
                    acc_q   <= 64'(idx_q);
                  end
                end
              end
              CL_REDUCE: begin
                if (active) begin
                  acc_q <= red_next;
                end
              end
              CL_MASKOUT: begin
                if (active) begin
                  any_active_q <= 1'b1;
                  if (src_bit) begin
                    found_q <= 1'b1;
                  end
                end
              end
              default: begin
              end
            endcase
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
    if (state_q == ST_LOAD && load_q < load_total) begin
      if (load_q < a_regs_q) begin
        a_buf_q[REGIDX_W'(load_q)] <= load_mem;
      end else if (load_q < a_regs_q + b_regs_q) begin
        b_buf_q <= load_mem;
      end else begin
        d_buf_q <= load_mem;
      end
    end

    if (state_q == ST_IDLE && ctrl.cmd_valid) begin
      mask_q <= v0_i;
    end

    if (state_q == ST_COPY && copy_rd_more) begin
      copy_data_q <= copy_mem;
    end

    if (state_q == ST_RUN && index_wait) begin
      b_elem_q <= truncate(index_word, b_w_q);
    end

    if (state_q == ST_RUN && idx_q < end_q && !index_wait && !need_flush) begin
      if ((class_q == CL_PERMUTE && perm_write) || (cmd_q.op == XOP_IOTA && active)) begin
        o_buf_q <= (o_buf_q & ~o_field) | ((VLEN'(perm_value) << dst_bit) & o_field);
      end
      if (class_q == CL_MASKOUT && active) begin
        d_buf_q[idx_q[7:0]] <= mask_out;
      end
    end
  end

  // ==========================================================================
  // VRF port
  // ==========================================================================
  logic             final_write;
  logic [ VLEN-1:0] final_mem;
  logic [VLENB-1:0] final_be;
  logic             scalar_write;
  logic [     63:0] scalar_value;
  logic [ VLEN-1:0] scalar_field;

  // Element 0 of vd from a reduction or vmv.s.x
  assign scalar_write = (cmd_q.op == XOP_MV_SX) ? (cmd_q.vstart < cmd_q.vl)
                      : (class_q == CL_REDUCE) && (cmd_q.vl != '0);
  assign scalar_value = (cmd_q.op == XOP_MV_SX) ? truncate(cmd_q.scalar, d_w_q) : acc_q;
  assign scalar_field = VLEN'(truncate('1, d_w_q));

  always_comb begin
    final_write = 1'b0;
    final_mem   = o_buf_q;
    final_be    = o_be_q;
    if (state_q == ST_FLUSH) begin
      // A mask result with no active element is not written, as in Spike
      if (class_q == CL_MASKOUT) begin
        final_write = any_active_q;
        final_mem   = d_buf_q;
        final_be    = '1;
      end else if (class_q == CL_REDUCE || cmd_q.op == XOP_MV_SX) begin
        final_write = scalar_write;
        final_mem   = (d_buf_q & ~scalar_field) | (VLEN'(scalar_value) & scalar_field);
        final_be    = '1;
      end else begin
        final_write = (o_be_q != '0);
      end
    end
  end

  always_comb begin
    vrf.rd_en   = 1'b0;
    vrf.rd_reg  = '0;
    vrf.wr_en   = 1'b0;
    vrf.wr_reg  = '0;
    vrf.wr_data = '0;
    vrf.wr_be   = '0;

    unique case (state_q)
      ST_COPY: begin
        vrf.rd_en  = copy_rd_more;
        vrf.rd_reg = cmd_q.vs2 + VREG_W'(copy_rd_q);
        if (copy_valid_q) begin
          vrf.wr_en   = 1'b1;
          vrf.wr_reg  = ((cmd_q.op == XOP_MVNR) ? cmd_q.vd : cmd_q.vs2) + VREG_W'(copy_wr_q);
          vrf.wr_data = copy_lane;
          vrf.wr_be   = '1;
        end
      end
      ST_LOAD: begin
        vrf.rd_en  = (load_q < load_total);
        vrf.rd_reg = load_reg;
      end
      ST_RUN: begin
        vrf.rd_en  = index_wait;
        vrf.rd_reg = cmd_q.vs1 + VREG_W'(index_pos[GBIT_W-1:8]);
        if (need_flush && !index_wait) begin
          vrf.wr_en   = 1'b1;
          vrf.wr_reg  = cmd_q.vd + VREG_W'(o_reg_q);
          vrf.wr_data = mem_to_lane(o_buf_q, d_w_q);
          vrf.wr_be   = be_to_lane(o_be_q, d_w_q);
        end
      end
      ST_FLUSH: begin
        vrf.wr_en = final_write;
        vrf.wr_reg  = cmd_q.vd + ((class_q == CL_PERMUTE || cmd_q.op == XOP_IOTA)
                                  ? VREG_W'(o_reg_q) : '0);
        vrf.wr_data = mem_to_lane(final_mem, d_w_q);
        vrf.wr_be = be_to_lane(final_be, d_w_q);
      end
      default: begin
      end
    endcase
  end

  // A relayout with save also hands the register to the lanes' save slot at
  // the layout of the instruction's destination
  assign save.wr_en   = (state_q == ST_COPY) && save_phase_q;
  assign save.wr_slot = cmd_q.vs2[1:0];
  assign save.wr_data = copy_lane;

  // ==========================================================================
  // Completion
  // ==========================================================================
  logic [63:0] xres;

  always_comb begin
    unique case (cmd_q.op)
      XOP_MV_XS: xres = sign_extend(a_buf_q[0][63:0], cmd_q.sew);
      XOP_FIRST: xres = found_q ? acc_q : '1;
      default:   xres = acc_q;
    endcase
  end

  assign ctrl.cmd_ready = (state_q == ST_IDLE);
  assign ctrl.done_valid = (state_q == ST_DONE);
  assign ctrl.done_id = cmd_q.id;
  assign ctrl.xres_valid = (state_q == ST_DONE) &&
                           (cmd_q.op == XOP_MV_XS || cmd_q.op == XOP_CPOP ||
                            cmd_q.op == XOP_FIRST);
  assign ctrl.xres = xres;

endmodule
