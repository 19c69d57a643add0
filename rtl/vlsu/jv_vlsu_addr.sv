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
  logic      [    CHUNK_W-1:0] chunk_q;
  logic      [    CHUNK_W-1:0] n_chunks_q;
  logic      [    CHUNK_W-1:0] n_pieces_q;
  logic      [    CHUNK_W-1:0] first_piece_q;
  logic      [           63:0] seg_q;
  logic      [           63:0] end_q;
  logic      [            2:0] piece_q;
  logic      [GROUP_IDX_W-1:0] window_q;

  // Local copy of the command, loaded when it starts, so that the slot
  // select ends in flip-flops. Synthesis drops the fields left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t                   cmd_q;
  slot_cmd_t                   cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [       VLEN-1:0] mask_q;
  logic      [       VLEN-1:0] mask;
  logic      [           63:0] stride3_q;
  slot_cmd_t                   next_cmd;
  logic                        out_free;
  logic                        out_ready;
  logic                        step;
  logic                        start;
  logic                        finish;
  logic                        streamed;
  logic                        seg_stream;
  logic      [            2:0] group_log2;

  assign next_cmd      = cmds_i[start_slot_i];
  assign cmd           = cmd_q;
  assign mask          = mask_q;
  assign out_free      = out_ready;
  assign group_log2    = 3'd5 - 3'(cmd.elem_log2);
  assign seg_stream    = seg_chunked(cmd);
  assign streamed      = cmd.row || seg_stream;

  // The next command starts in the cycle the current one finishes
  assign start_ready_o = !busy_q || finish;
  assign start         = start_valid_i && start_ready_o;
  assign busy_o        = busy_q;

  // ==========================================================================
  // Unit-stride chunks
  // ==========================================================================
  // A segment stream is cut into windows of nf + 1 pieces of 32 bytes, one
  // register of every field. Its chunks count pieces and windows, and the
  // chunk that completes a window carries the byte enables of its registers.
  // A segment store reads a window before it writes it, so its writes trail
  // its reads by one window of chunks.
  logic [            4:0] offset;
  logic [    CHUNK_W-1:0] fields;
  logic [    CHUNK_W-1:0] lag;
  logic [           63:0] chunk_addr;
  logic                   chunk_phantom;
  logic                   chunk_group;
  logic                   chunk_put;
  logic [GROUP_IDX_W-1:0] chunk_index;
  logic                   chunk_done;
  logic                   window_end;
  logic                   seg_store;

  assign offset = cmd.base[4:0];
  assign fields = CHUNK_W'(cmd.nf) + 1'b1;
  assign seg_store = seg_stream && cmd.store;
  assign lag = seg_store ? fields : '0;
  assign chunk_addr    = {cmd.base[63:5], 5'd0} +
                         {{(59 - CHUNK_W) {1'b0}}, first_piece_q + chunk_q - lag, 5'd0};
  assign chunk_done = (chunk_q == n_chunks_q);
  assign window_end = (piece_q == cmd.nf);
  assign chunk_put = (chunk_q >= fields) && (chunk_q < n_pieces_q + fields);

  assign chunk_phantom = !((chunk_addr < end_q) && (chunk_addr + 64'd32 > seg_q));

  // A load chunk completes the register that started in the chunk before it,
  // unless the base is row aligned. A store chunk reads the register that
  // starts in it.
  always_comb begin
    if (seg_store) begin
      chunk_index = window_q;
      chunk_group = (window_q <= cmd.glast);
    end else if (seg_stream) begin
      chunk_index = window_q;
      chunk_group = (offset == '0) || (chunk_q != '0);
    end else if (cmd.store) begin
      chunk_index = GROUP_IDX_W'(cmd.g0 + chunk_q);
      chunk_group = (chunk_index <= cmd.glast);
    end else if (offset != '0) begin
      chunk_index = GROUP_IDX_W'(cmd.g0 + chunk_q - 1'b1);
      chunk_group = (chunk_q != '0);
    end else begin
      chunk_index = GROUP_IDX_W'(cmd.g0 + chunk_q);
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

  // ==========================================================================
  // Index words
  // ==========================================================================
  // The indices of each group of four elements are fetched one group ahead
  // into a queue of two, so that the index grant and the address add sit in
  // separate cycles. The fetch asks while the queue has room by its count
  // alone and does not look at the mask. A group leaves the queue when the
  // elements move past it.
  localparam int unsigned IX_DEPTH = 2;

  logic [    VL_W-1:0]             fetch_q;
  logic [         1:0]             ix_count_q;
  logic                            ix_head_q;
  logic                            ix_tail_q;
  logic [IX_DEPTH-1:0][ 3:0][63:0] ix_words_q;
  logic                            ix_push;
  logic                            ix_pop;
  logic                            ix_ready;
  logic [         3:0][63:0]       lane_index;
  logic [         3:0][63:0]       fetch_index;
  logic [         2:0]             index_slot;

  assign ix_req_o   = busy_q && cmd.indexed && !cmd.empty && (fetch_q < cmd.evl) &&
                      (ix_count_q != 2'(IX_DEPTH)) && !stop_i[slot_q];
  assign ix_reg_o = cmd.vs2 + VREG_W'(fetch_q >> (3'd5 - 3'(cmd.idx_log2)));
  assign ix_id_o = cmd.id;
  assign index_slot = 3'(fetch_q >> 2) & 3'((8 >> cmd.idx_log2) - 1);
  assign ix_push = ix_req_o && ix_gnt_i;
  assign ix_ready = !cmd.indexed || (ix_count_q != '0);
  assign lane_index = ix_words_q[ix_head_q];
  assign index_value = lane_index[elem_q[1:0]];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      logic [63:0] shifted;
      shifted = ix_data_i[64*k+:64] >> ({3'd0, index_slot} << (3 + cmd.idx_log2));
      unique case (cmd.idx_log2)
        2'd0:    fetch_index[k] = {56'd0, shifted[7:0]};
        2'd1:    fetch_index[k] = {48'd0, shifted[15:0]};
        2'd2:    fetch_index[k] = {32'd0, shifted[31:0]};
        default: fetch_index[k] = shifted;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ix_count_q <= '0;
      ix_head_q  <= 1'b0;
      ix_tail_q  <= 1'b0;
    end else if (start) begin
      ix_count_q <= '0;
      ix_head_q  <= 1'b0;
      ix_tail_q  <= 1'b0;
    end else begin
      ix_count_q <= ix_count_q + 2'(ix_push) - 2'(ix_pop);
      if (ix_push) ix_tail_q <= !ix_tail_q;
      if (ix_pop) ix_head_q <= !ix_head_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      fetch_q <= {next_cmd.vstart[VL_W-1:2], 2'd0};
    end else if (ix_push) begin
      fetch_q <= fetch_q + VL_W'(4);
    end
    if (ix_push) begin
      ix_words_q[ix_tail_q] <= fetch_index;
    end
  end

  assign elem_addr = need_index ? (cmd.base + index_value)
                                : (seg_q + 64'({field_q, 3'd0} >> (2'd3 - cmd.elem_log2)));
  assign elem_vreg = cmd.vd + VREG_W'({2'd0, field_q} << cmd.regs_log2) +
                     VREG_W'(elem_q >> group_log2);
  assign elem_pos = elem_q[4:0] & 5'((32 >> cmd.elem_log2) - 1);

  // ==========================================================================
  // Element groups
  // ==========================================================================
  // Without segments or the mask layout, the active elements from elem_q to
  // the next multiple of four leave together while they stay in the 32-byte
  // block of the first one and are aligned. The group then reads one index
  // word and makes one item.
  logic                  grouped;
  logic [     1:0]       lane0;
  logic [     2:0]       size_mask;
  logic [     3:0]       active;
  logic                  any_active;
  logic [     1:0]       first_lane;
  logic [    63:0]       first_addr;
  logic [     3:0]       take;
  logic [     3:0]       rest;
  logic [     1:0]       next_lane;
  logic [    63:0]       stride_times[5];
  logic [     3:0][63:0] lane_addr;
  logic [VL_W-1:0]       first_elem;

  assign grouped   = !cmd.row && (cmd.nf == '0) && (cmd.layout != EW_1);
  assign lane0     = elem_q[1:0];
  assign size_mask = 3'((4'd1 << cmd.elem_log2) - 4'd1);

  always_comb begin
    stride_times[0] = '0;
    stride_times[1] = cmd.stride;
    stride_times[2] = cmd.stride << 1;
    stride_times[3] = stride3_q;
    stride_times[4] = cmd.stride << 2;
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      logic [VL_W-1:0] e;
      e = {elem_q[VL_W-1:2], 2'(k)};
      active[k] = (2'(k) >= lane0) && (e < cmd.evl) && (e >= cmd.vstart) &&
                  (cmd.vm || mask[e[7:0]]);
      if (cmd.indexed) begin
        lane_addr[k] = cmd.base + lane_index[k];
      end else if (2'(k) >= lane0) begin
        lane_addr[k] = seg_q + stride_times[3'(k)-3'(lane0)];
      end else begin
        lane_addr[k] = seg_q;
      end
    end
  end

  always_comb begin
    logic run;
    any_active = (active != '0);
    first_lane = 2'd0;
    for (int k = 3; k >= 0; k--) begin
      if (active[k]) first_lane = 2'(k);
    end
    first_addr = lane_addr[first_lane];
    run        = ((first_addr[2:0] & size_mask) == '0);
    take       = '0;
    for (int k = 0; k < 4; k++) begin
      if (active[k]) begin
        if (2'(k) == first_lane) begin
          take[k] = 1'b1;
        end else if (2'(k) > first_lane) begin
          if (run && (lane_addr[k][63:5] == first_addr[63:5]) &&
              ((lane_addr[k][2:0] & size_mask) == '0)) begin
            take[k] = 1'b1;
          end else begin
            run = 1'b0;
          end
        end
      end
    end
    rest      = active & ~take;
    next_lane = 2'd0;
    for (int k = 3; k >= 0; k--) begin
      if (rest[k]) next_lane = 2'(k);
    end
  end

  assign first_elem = {elem_q[VL_W-1:2], first_lane};

  // ==========================================================================
  // Step
  // ==========================================================================
  logic  emit;
  item_t item;

  assign finish = busy_q && out_free && (stop_i[slot_q] || (streamed ? chunk_done : elem_done));

  always_comb begin
    emit = 1'b0;
    step = 1'b0;
    if (busy_q && out_free && !finish) begin
      if (streamed) begin
        emit = 1'b1;
        step = 1'b1;
      end else if (!ix_ready) begin
        step = 1'b0;
      end else if (grouped) begin
        step = 1'b1;
        emit = any_active;
      end else if (elem_skip) begin
        step = 1'b1;
      end else begin
        emit = 1'b1;
        step = 1'b1;
      end
    end
  end

  // The index group leaves the queue with the step that leaves its elements
  always_comb begin
    ix_pop = 1'b0;
    if (step && cmd.indexed) begin
      if (grouped) begin
        ix_pop = !(any_active && rest != '0);
      end else begin
        ix_pop = (elem_q[1:0] == 2'd3) && (elem_skip || (last_field && !probe_q));
      end
    end
  end

  always_comb begin
    item        = '0;
    item.slot   = slot_q;
    item.kind   = finish ? IT_END : (streamed ? IT_CHUNK : IT_ELEM);
    item.elem   = elem_q;
    item.remote = cmd.remote;
    if (streamed) begin
      item.addr  = chunk_addr;
      item.vreg  = cmd.vd + VREG_W'(chunk_index);
      item.pos   = seg_stream ? 5'(piece_q) : '0;
      item.group = chunk_group;
      item.first = (chunk_q == '0);
      if (seg_store) begin
        item.vreg  = cmd.vd + VREG_W'(chunk_index) + VREG_W'({2'd0, piece_q} << cmd.regs_log2);
        item.first = (chunk_q <= fields);
        item.put   = chunk_put;
      end
      item.phantom = chunk_phantom;
      item.be      = group_be;
    end else if (grouped) begin
      item.elem  = first_elem;
      item.addr  = first_addr;
      item.vreg  = cmd.vd + VREG_W'(first_elem >> group_log2);
      item.pos   = first_elem[4:0] & 5'((32 >> cmd.elem_log2) - 1);
      item.lanes = take;
      for (int k = 0; k < 4; k++) item.offs[k] = lane_addr[k][4:0];
    end else begin
      item.addr  = elem_addr;
      item.vreg  = elem_vreg;
      item.pos   = elem_pos;
      item.probe = probe_q && !finish;
      item.lanes = 4'b0001 << elem_q[1:0];
      item.offs  = {4{elem_addr[4:0]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= 1'b1;
    end else if (finish) begin
      busy_q <= 1'b0;
    end
  end

  // Two items are buffered, so that room for the next one is known from the
  // count alone and the index request never waits on the issue stage
  logic [1:0] out_count;

  jv_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(2)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(emit || finish),
      .push_ready_o(out_ready),
      .push_data_i (item),
      .pop_valid_o (item_valid_o),
      .pop_ready_i (item_ready_i),
      .pop_data_o  (item_o),
      .count_o     (out_count)
  );

  // Chunk stream of the starting command
  logic [3:0] next_fields;
  logic [4:0] next_regs;
  logic [4:0] next_pieces;
  logic [4:0] next_lag;
  logic       next_seg;

  assign next_fields = {1'b0, next_cmd.nf} + 4'd1;
  assign next_seg    = seg_chunked(next_cmd);
  assign next_regs   = 5'(next_cmd.glast - next_cmd.g0) + 5'd1;
  assign next_pieces = next_seg ? 5'(next_regs * 5'(next_fields)) : next_regs;
  assign next_lag    = (next_seg && next_cmd.store) ? 5'(next_fields) : '0;

  // Strided accesses walk from element zero, because the start address for
  // vstart would need a multiply by the stride
  always_ff @(posedge clk_i) begin
    if (start) begin
      slot_q <= start_slot_i;
      cmd_q <= next_cmd;
      mask_q <= masks_i[start_slot_i];
      stride3_q <= next_cmd.stride + (next_cmd.stride << 1);
      field_q <= '0;
      chunk_q <= '0;
      piece_q <= '0;
      window_q <= next_cmd.g0;
      first_piece_q <= next_seg ? CHUNK_W'(next_cmd.g0 * next_fields) : CHUNK_W'(next_cmd.g0);
      n_pieces_q <= next_pieces;
      n_chunks_q    <= next_cmd.empty ? '0 :
                       next_pieces + next_lag + CHUNK_W'(next_cmd.base[4:0] != '0);
      end_q <= next_cmd.base + 64'((13'(next_cmd.evl) * 13'(next_fields)) << next_cmd.elem_log2);
      probe_q <= next_cmd.store && next_cmd.check && (next_cmd.nf != '0);
      if (next_cmd.strided) begin
        elem_q <= '0;
        seg_q  <= next_cmd.base;
      end else begin
        elem_q <= next_cmd.vstart;
        seg_q  <= next_cmd.base +
                  64'((13'(next_cmd.vstart) * 13'({1'b0, next_cmd.nf} + 4'd1))
                      << next_cmd.elem_log2);
      end
    end else if (step) begin
      if (streamed) begin
        chunk_q <= chunk_q + 1'b1;
        if (seg_store || (seg_stream && chunk_group)) begin
          piece_q <= window_end ? '0 : piece_q + 1'b1;
          if (window_end) begin
            window_q <= window_q + 1'b1;
          end
        end
      end else if (grouped) begin
        if (any_active && rest != '0) begin
          elem_q <= {elem_q[VL_W-1:2], next_lane};
          seg_q  <= lane_addr[next_lane];
        end else begin
          elem_q <= {elem_q[VL_W-1:2] + 1'b1, 2'd0};
          seg_q  <= seg_q + stride_times[3'd4-3'(lane0)];
        end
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

  // The count is only needed by the FIFO itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_count;
  assign unused_count = ^out_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
