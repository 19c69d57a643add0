// ============================================================================
// jv_vlsu_addr.sv : Element and chunk address generation
// ============================================================================

module jv_vlsu_addr
  import jv_vec_pkg::*;
  import jv_vlsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  start_valid_i,
    input  slot_t start_slot_i,
    output logic  start_ready_o,
    output logic  busy_o,

    input slot_cmd_t                         cmds_i [N_SLOTS],
    input logic      [N_SLOTS-1:0][VLEN-1:0] masks_i,
    input logic      [N_SLOTS-1:0]           stop_i,

    output logic              ix_req_o,
    output logic [ VID_W-1:0] ix_id_o,
    output logic [VREG_W-1:0] ix_reg_o,
    input  logic              ix_gnt_i,
    input  logic [  VLEN-1:0] ix_data_i,

    output logic  item_valid_o,
    input  logic  item_ready_i,
    output item_t item_o
);

  // ==========================================================================
  // Command state
  // ==========================================================================
  logic                        busy_q;
  slot_t                       slot_q;
  logic      [       VL_W-1:0] elem_q;
  logic      [            2:0] field_q;
  logic                        probe_q;
  logic                        probe_segments;
  logic      [GROUP_IDX_W-1:0] chunk_q;
  logic      [           63:0] seg_q;
  logic                        out_valid_q;
  item_t                       out_q;

  // Each stage reads only some fields of the slot
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t                   cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [       VLEN-1:0] mask;
  logic                        out_free;
  logic                        step;
  logic                        start;
  logic                        finish;
  logic      [            2:0] group_log2;

  assign cmd           = cmds_i[slot_q];
  assign mask          = masks_i[slot_q];
  assign out_free      = !out_valid_q || item_ready_i;
  assign group_log2    = 3'd5 - 3'(cmd.elem_log2);

  // The next command starts in the cycle the current one finishes
  assign start_ready_o = !busy_q || finish;
  assign start         = start_valid_i && start_ready_o;
  assign busy_o        = busy_q;

  // ==========================================================================
  // Unit-stride chunks
  // ==========================================================================
  logic [            4:0] offset;
  logic [GROUP_IDX_W-1:0] n_chunks;
  logic [           63:0] chunk_addr;
  logic [           63:0] start_byte;
  logic [           63:0] end_byte;
  logic                   chunk_phantom;
  logic                   chunk_group;
  logic [GROUP_IDX_W-1:0] chunk_index;
  logic                   chunk_done;

  assign offset        = cmd.base[4:0];
  assign n_chunks      = cmd.empty ? '0 : (cmd.glast - cmd.g0 + 1'b1 + GROUP_IDX_W'(offset != '0));
  assign chunk_addr    = {cmd.base[63:5], 5'd0} + {55'd0, cmd.g0 + chunk_q, 5'd0};
  assign start_byte    = cmd.base + (64'(cmd.vstart) << cmd.elem_log2);
  assign end_byte      = cmd.base + (64'(cmd.evl) << cmd.elem_log2);
  assign chunk_done    = (chunk_q == n_chunks);

  assign chunk_phantom = !((chunk_addr < end_byte) && (chunk_addr + 64'd32 > start_byte));

  // A load chunk completes the register that started in the chunk before it,
  // unless the base is row aligned. A store chunk reads the register that
  // starts in it.
  always_comb begin
    if (cmd.store) begin
      chunk_index = cmd.g0 + chunk_q;
      chunk_group = (chunk_index <= cmd.glast);
    end else if (offset != '0) begin
      chunk_index = cmd.g0 + chunk_q - 1'b1;
      chunk_group = (chunk_q != '0);
    end else begin
      chunk_index = cmd.g0 + chunk_q;
      chunk_group = 1'b1;
    end
  end

  // Byte enables of register chunk_index in memory order
  logic        [        9:0] elem_base;
  logic        [GROUP_B-1:0] mask_window;
  logic signed [       13:0] low_byte;
  logic signed [       13:0] high_byte;
  logic        [GROUP_B-1:0] group_be;

  assign elem_base   = 10'(chunk_index) << group_log2;
  assign mask_window = GROUP_B'(mask >> elem_base);
  assign low_byte    = 14'((14'(cmd.vstart) << cmd.elem_log2)) - 14'({chunk_index, 5'd0});
  assign high_byte   = 14'((14'(cmd.evl) << cmd.elem_log2)) - 14'({chunk_index, 5'd0});

  always_comb begin
    for (int b = 0; b < GROUP_B; b++) begin
      logic [4:0] element;
      element = 5'(b) >> cmd.elem_log2;
      group_be[b] = (14'(b) >= low_byte) && (14'(b) < high_byte) &&
                    (cmd.vm || mask_window[element]);
    end
  end

  // ==========================================================================
  // Elements
  // ==========================================================================
  logic              elem_done;
  logic              elem_skip;
  logic              need_index;
  logic [      63:0] elem_addr;
  logic [      63:0] index_value;
  logic [VREG_W-1:0] elem_vreg;
  logic [       4:0] elem_pos;
  logic              last_field;

  assign elem_done = cmd.empty || (elem_q >= cmd.evl);
  assign elem_skip = (field_q == '0) && ((elem_q < cmd.vstart) || !(cmd.vm || mask[elem_q[7:0]]));
  assign need_index = cmd.indexed && (field_q == '0);
  assign last_field = (field_q == cmd.nf);
  assign probe_segments = cmd.store && cmd.check && (cmd.nf != '0);

  // Index element read from the lane-ordered register
  logic [63:0] index_lane;
  logic [ 2:0] index_slot;

  assign ix_reg_o   = cmd.vs2 + VREG_W'(elem_q >> (3'd5 - 3'(cmd.idx_log2)));
  assign ix_id_o    = cmd.id;
  assign index_lane = ix_data_i[64*elem_q[1:0]+:64];
  assign index_slot = 3'(elem_q >> 2) & 3'((8 >> cmd.idx_log2) - 1);

  always_comb begin
    logic [63:0] shifted;
    shifted = index_lane >> ({3'd0, index_slot} << (3 + cmd.idx_log2));
    unique case (cmd.idx_log2)
      2'd0:    index_value = {56'd0, shifted[7:0]};
      2'd1:    index_value = {48'd0, shifted[15:0]};
      2'd2:    index_value = {32'd0, shifted[31:0]};
      default: index_value = shifted;
    endcase
  end

  assign elem_addr = need_index ? (cmd.base + index_value)
                                : (seg_q + 64'({field_q, 3'd0} >> (2'd3 - cmd.elem_log2)));
  assign elem_vreg = cmd.vd + VREG_W'({2'd0, field_q} << cmd.regs_log2) +
                     VREG_W'(elem_q >> group_log2);
  assign elem_pos = elem_q[4:0] & 5'((32 >> cmd.elem_log2) - 1);

  // ==========================================================================
  // Step
  // ==========================================================================
  logic  emit;
  item_t item;

  assign finish   = busy_q && out_free && (stop_i[slot_q] || (cmd.row ? chunk_done : elem_done));
  assign ix_req_o = busy_q && out_free && !cmd.row && !finish && !elem_skip && need_index;

  always_comb begin
    emit = 1'b0;
    step = 1'b0;
    if (busy_q && out_free && !finish) begin
      if (cmd.row) begin
        emit = 1'b1;
        step = 1'b1;
      end else if (elem_skip) begin
        step = 1'b1;
      end else if (!need_index || ix_gnt_i) begin
        emit = 1'b1;
        step = 1'b1;
      end
    end
  end

  always_comb begin
    item        = '0;
    item.slot   = slot_q;
    item.kind   = finish ? IT_END : (cmd.row ? IT_CHUNK : IT_ELEM);
    item.elem   = elem_q;
    item.remote = cmd.remote;
    if (cmd.row) begin
      item.addr    = chunk_addr;
      item.vreg    = cmd.vd + VREG_W'(chunk_index);
      item.group   = chunk_group;
      item.first   = (chunk_q == '0);
      item.phantom = chunk_phantom;
      item.be      = group_be;
    end else begin
      item.addr  = elem_addr;
      item.vreg  = elem_vreg;
      item.pos   = elem_pos;
      item.probe = probe_q && !finish;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
      end else if (finish) begin
        busy_q <= 1'b0;
      end
      if (emit || finish) begin
        out_valid_q <= 1'b1;
      end else if (item_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit || finish) begin
      out_q <= item;
    end
  end

  // Strided accesses walk from element zero, because the start address for
  // vstart would need a multiply by the stride
  always_ff @(posedge clk_i) begin
    if (start) begin
      slot_q <= start_slot_i;
      field_q <= '0;
      chunk_q <= '0;
      probe_q <= cmds_i[start_slot_i].store && cmds_i[start_slot_i].check &&
                 (cmds_i[start_slot_i].nf != '0);
      if (cmds_i[start_slot_i].strided) begin
        elem_q <= '0;
        seg_q  <= cmds_i[start_slot_i].base;
      end else begin
        elem_q <= cmds_i[start_slot_i].vstart;
        seg_q  <= cmds_i[start_slot_i].base +
                  64'((13'(cmds_i[start_slot_i].vstart) * 13'({1'b0, cmds_i[start_slot_i].nf} + 4'd1))
                      << cmds_i[start_slot_i].elem_log2);
      end
    end else if (step) begin
      if (cmd.row) begin
        chunk_q <= chunk_q + 1'b1;
      end else if (elem_skip) begin
        elem_q <= elem_q + 1'b1;
        seg_q  <= seg_q + cmd.stride;
      end else begin
        if (last_field) begin
          field_q <= '0;
          if (probe_segments) begin
            probe_q <= !probe_q;
          end
          if (!probe_q) begin
            elem_q <= elem_q + 1'b1;
          end
        end else begin
          field_q <= field_q + 1'b1;
        end
        if (need_index) begin
          seg_q <= elem_addr;
        end else if (last_field && !probe_q) begin
          seg_q <= seg_q + cmd.stride;
        end
      end
    end
  end

  assign item_valid_o = out_valid_q;
  assign item_o       = out_q;

endmodule
