// ============================================================================
// jv_vlsu_ret.sv : Responses and load write-back
// ============================================================================

module jv_vlsu_ret
  import jv_vec_pkg::*;
  import jv_vlsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slot_cmd_t cmds_i[N_SLOTS],

    input  logic ret_valid_i,
    output logic ret_ready_o,
    input  ret_t ret_i,

    input  logic            tcm_accept_i,
    input  logic            tcm_read_i,
    input  logic            tcm_read_issue_i,
    input  logic            tcm_rsp_valid_i,
    input  logic [VLEN-1:0] tcm_rsp_data_i,
    output logic            tcm_credit_o,

    input  logic   outst_valid_i,
    output logic   outst_ready_o,
    input  outst_t outst_i,

    input  logic                                      rsp_valid_i,
    output logic                                      rsp_ready_o,
    input  jv_pkg::status_e                           rsp_status_i,
    input  logic            [                    1:0] rsp_beat_i,
    input  logic                                      rsp_last_i,
    input  logic            [jv_pkg::FLIT_DATA_W-1:0] rsp_data_i,

    output logic               lw_req_o,
    output logic [  VID_W-1:0] lw_id_o,
    output logic [ VREG_W-1:0] lw_reg_o,
    input  logic               lw_take_i,
    output logic [   VLEN-1:0] wr_data_o,
    output logic [GROUP_B-1:0] wr_be_o,

    output logic              old_req_o,
    output logic [VREG_W-1:0] old_reg_o,
    input  logic              old_gnt_i,
    input  logic [  VLEN-1:0] old_data_i,

    output logic                returned_o,
    output slot_t               returned_slot_o,
    output logic  [N_VREGS-1:0] wr_rel_o,
    output logic  [N_VREGS-1:0] end_rel_o,
    output logic                lw_light_o,
    input  logic  [N_SLOTS-1:0] reported_i,
    output logic                late_valid_o,
    output slot_t               late_slot_o,
    output logic  [   VL_W-1:0] late_elem_o,
    output logic  [       31:0] late_addr_o,
    output logic                bus_err_o,
    output logic                bus_err_store_o,
    output logic                bus_err_more_o,
    output logic  [       63:0] bus_err_addr_o,
    output logic                busy_o
);

  import jv_pkg::*;

  localparam int unsigned OUTST_W = $bits(outst_t);
  localparam int unsigned RET_W = $bits(ret_t);

  // ==========================================================================
  // TCM responses
  // ==========================================================================
  logic                           op_valid;
  logic                           op_ready;
  logic                           tcm_data_ready;
  logic                           op_read;
  logic [$clog2(TCM_DEPTH+1)-1:0] op_count;
  logic                           tcm_data_valid;
  logic                           tcm_data_pop;
  logic [               VLEN-1:0] tcm_data;
  logic [$clog2(TCM_DEPTH+1)-1:0] tcm_data_count;
  logic [$clog2(TCM_DEPTH+1)-1:0] reads_q;

  // Writes are answered too, so every accepted request is tracked
  jv_fifo #(
      .WIDTH(1),
      .DEPTH(TCM_DEPTH)
  ) u_tcm_ops (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(tcm_accept_i),
      .push_ready_o(op_ready),
      .push_data_i (tcm_read_i),
      .pop_valid_o (op_valid),
      .pop_ready_i (tcm_rsp_valid_i),
      .pop_data_o  (op_read),
      .count_o     (op_count)
  );

  jv_fifo #(
      .WIDTH(VLEN),
      .DEPTH(TCM_DEPTH)
  ) u_tcm_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(tcm_rsp_valid_i && op_valid && op_read),
      .push_ready_o(tcm_data_ready),
      .push_data_i (tcm_rsp_data_i),
      .pop_valid_o (tcm_data_valid),
      .pop_ready_i (tcm_data_pop),
      .pop_data_o  (tcm_data),
      .count_o     (tcm_data_count)
  );

  // Reads from issue to the pop of their row, so the data queue never
  // overflows. Counting from issue covers the request register in front of
  // the TCM, which is why the queue holds five rows where the loop from
  // acceptance to pop is four cycles.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + tcm_read_issue_i - tcm_data_pop;
    end
  end

  assign tcm_credit_o = (reads_q < ($clog2(TCM_DEPTH + 1))'(TCM_DEPTH));

  // ==========================================================================
  // Remote responses
  // ==========================================================================
  logic                 head_valid;
  logic                 head_pop;
  logic   [OUTST_W-1:0] head_bits;
  outst_t               head;
  logic   [        4:0] outst_count;
  logic   [ WORD_W-1:0] collect_q;
  logic                 collect_err_q;
  logic   [ WORD_W-1:0] collect_next;
  logic   [        1:0] beat_slot;
  logic                 rsp_err;
  logic                 rsp_fire;
  logic                 word_valid_q;
  logic   [ WORD_W-1:0] word_q;
  logic                 word_err_q;
  logic   [  USE_W-1:0] word_uses_q;
  logic   [       31:6] word_addr_q;
  logic   [  USE_W-1:0] used_q;
  logic                 word_pop;
  logic                 word_free;
  logic                 rsp_bus_err;
  logic                 late_bus_err;

  jv_fifo #(
      .WIDTH(OUTST_W),
      .DEPTH(jv_vec_pkg::REMOTE_OUTST)
  ) u_outst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(outst_valid_i),
      .push_ready_o(outst_ready_o),
      .push_data_i (outst_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head_bits),
      .count_o     (outst_count)
  );

  assign head      = outst_t'(head_bits);
  // The word register must be empty before a last beat is taken, not
  // emptying in the same cycle, so that the response ready does not depend
  // on the load write grant
  assign word_free = !word_valid_q;
  assign beat_slot = head.multi ? rsp_beat_i : head.chunk;
  assign rsp_err   = (rsp_status_i != ST_OK);

  // A single-beat response carries its bytes in their lanes of the word
  always_comb begin
    collect_next = collect_q;
    collect_next[FLIT_DATA_W*beat_slot+:FLIT_DATA_W] = rsp_data_i;
  end

  assign rsp_ready_o = head_valid && (head.store || !rsp_last_i || word_free);
  assign rsp_fire    = rsp_valid_i && rsp_ready_o;
  assign head_pop    = rsp_fire && rsp_last_i;
  assign rsp_bus_err = rsp_fire && rsp_last_i && (rsp_err || collect_err_q) && !head.check;

  // A late load error and an error response can meet in one cycle only when
  // the response is a store's, because a load's last beat waits for the word
  // register that the late load is still using. The load answered first, so
  // its address is given and the store is flagged as a further error.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      collect_err_q   <= 1'b0;
      word_valid_q    <= 1'b0;
      bus_err_o       <= 1'b0;
      bus_err_store_o <= 1'b0;
      bus_err_more_o  <= 1'b0;
    end else begin
      bus_err_o       <= rsp_bus_err || late_bus_err;
      bus_err_store_o <= rsp_bus_err && !late_bus_err && head.store;
      bus_err_more_o  <= rsp_bus_err && late_bus_err;
      if (rsp_fire) begin
        collect_err_q <= rsp_last_i ? 1'b0 : (collect_err_q || rsp_err);
      end
      if (rsp_fire && rsp_last_i && !head.store) begin
        word_valid_q <= 1'b1;
      end else if (word_pop) begin
        word_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire && !head.store) begin
      collect_q <= collect_next;
    end
    if (rsp_fire && rsp_last_i && !head.store) begin
      word_q      <= collect_next;
      word_err_q  <= rsp_err || collect_err_q;
      word_uses_q <= head.uses;
      word_addr_q <= head.addr[31:6];
    end
    if (late_bus_err) begin
      bus_err_addr_o <= {32'd0, word_addr_q, 6'd0};
    end else if (rsp_bus_err) begin
      bus_err_addr_o <= {32'd0, head.addr};
    end
  end

  // ==========================================================================
  // Return entries
  // ==========================================================================
  logic       [              RET_W-1:0] entry_bits;
  logic                                 entry_valid;
  logic                                 entry_pop;
  ret_t                                 entry;
  elem_info_t                           info;
  logic       [                    1:0] first_lane;
  // Only the layout fields of the slot are read here
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t                            ecmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [$clog2(RET_DEPTH+1)-1:0] ret_count;

  jv_vlsu_queue #(
      .WIDTH(RET_W),
      .DEPTH(RET_DEPTH)
  ) u_ret (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ret_valid_i),
      .push_ready_o(ret_ready_o),
      .push_data_i (ret_i),
      .pop_valid_o (entry_valid),
      .pop_ready_i (entry_pop),
      .pop_data_o  (entry_bits),
      .count_o     (ret_count)
  );

  assign entry = ret_t'(entry_bits);
  assign info  = elem_info_t'(entry.be[$bits(elem_info_t)-1:0]);

  always_comb begin
    first_lane = 2'd0;
    for (int k = 3; k >= 0; k--) begin
      if (info.lanes[k]) first_lane = 2'(k);
    end
  end
  assign ecmd = cmds_i[entry.slot];

  // ==========================================================================
  // Source data
  // ==========================================================================
  logic              needs_data;
  logic              data_ok;
  logic              source_err;
  logic [WORD_W-1:0] source;
  logic [      63:0] dword;
  logic [      63:0] value;
  logic [  VLEN-1:0] chunk;
  logic [  VLEN-1:0] prev_chunk_q;
  logic [  VLEN-1:0] group_mem;
  logic [       4:0] offset;

  assign needs_data = (entry.kind != IT_END) && !entry.phantom;
  assign data_ok    = !needs_data || (entry.remote ? word_valid_q : tcm_data_valid);
  assign source_err = entry.remote && word_err_q;
  assign source     = entry.remote ? word_q : {{VLEN{1'b0}}, tcm_data};
  assign dword      = source[64*entry.offset[5:3]+:64] >> {entry.offset[2:0], 3'd0};
  assign value      = source_err ? '0 : dword;
  assign offset     = ecmd.base[4:0];

  always_comb begin
    if (entry.phantom || source_err) begin
      chunk = '0;
    end else if (entry.remote) begin
      chunk = entry.offset[5] ? word_q[WORD_W-1:VLEN] : word_q[VLEN-1:0];
    end else begin
      chunk = tcm_data;
    end
  end

  // Register byte b is stream byte offset + b
  always_comb begin
    group_mem = (offset == '0) ? chunk : VLEN'({chunk, prev_chunk_q} >> {offset, 3'd0});
  end

  // ==========================================================================
  // Late errors of checked loads
  // ==========================================================================
  logic               consume;

  // An error on an element of a checked load that is consumed before the
  // check report becomes a precise fault. That element and every later one
  // of the command are left unwritten. After the report it is a bus error,
  // raised once per word, and the element is written as zero.
  logic [N_SLOTS-1:0] err_seen_q;
  logic               elem_err;
  logic               suppress;

  assign elem_err = entry_valid && (entry.kind == IT_ELEM) && ecmd.check && source_err &&
                    !reported_i[entry.slot];
  assign suppress = (entry.kind == IT_ELEM) && ecmd.check && (err_seen_q[entry.slot] || elem_err);
  assign late_bus_err = consume && (entry.kind == IT_ELEM) && ecmd.check && source_err &&
                        reported_i[entry.slot] && !err_seen_q[entry.slot] && (used_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_seen_q <= '0;
    end else begin
      if (consume && elem_err) begin
        err_seen_q[entry.slot] <= 1'b1;
      end
      if (returned_o) begin
        err_seen_q[entry.slot] <= 1'b0;
      end
    end
  end

  assign late_valid_o = consume && elem_err && !err_seen_q[entry.slot];
  assign late_slot_o  = entry.slot;
  assign late_elem_o  = {info.quad, first_lane};
  assign late_addr_o  = {word_addr_q[31:6], entry.offset};

  // ==========================================================================
  // Element placement
  // ==========================================================================
  logic [   VLEN-1:0]       elem_data;
  logic [   VLEN-1:0]       elem_bits;
  logic [GROUP_B-1:0]       elem_be;

  // Elements are aligned, so each lies in one doubleword of the block
  logic [   VLEN-1:0]       block;
  logic [        3:0][63:0] lane_value;

  assign block = (entry.remote && entry.offset[5]) ? source[WORD_W-1:VLEN] : source[VLEN-1:0];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      lane_value[k] = block[64*info.offs[k][4:3]+:64] >> {info.offs[k][2:0], 3'd0};
    end
  end

  always_comb begin
    logic [ 7:0] bytes;
    logic [ 2:0] lane_byte;
    logic [63:0] masked;
    elem_data = '0;
    elem_bits = '0;
    elem_be   = '0;
    masked    = '0;
    bytes     = 8'((9'd1 << (4'd1 << ecmd.elem_log2)) - 9'd1);
    lane_byte = 3'(entry.pos[4:2] << ecmd.elem_log2);
    if (ecmd.layout == EW_1) begin
      for (int l = 0; l < 4; l++) begin
        elem_data[64*l+2*entry.pos] = value[l];
        elem_data[64*l+2*entry.pos+1] = value[l+4];
        elem_bits[64*l+2*entry.pos] = 1'b1;
        elem_bits[64*l+2*entry.pos+1] = 1'b1;
        elem_be[8*l+32'(entry.pos[4:2])] = 1'b1;
      end
    end else begin
      for (int k = 0; k < 4; k++) begin
        for (int b = 0; b < 8; b++) begin
          masked[8*b+:8] = (bytes[b] && !source_err) ? lane_value[k][8*b+:8] : 8'd0;
        end
        if (info.lanes[k]) begin
          elem_data[64*k+:64] = masked << {lane_byte, 3'd0};
          elem_be[8*k+:8]     = bytes << lane_byte;
        end
      end
    end
  end

  function automatic logic [VLEN-1:0] bytes_to_bits(logic [GROUP_B-1:0] be);
    logic [VLEN-1:0] bits;
    for (int b = 0; b < GROUP_B; b++) bits[8*b+:8] = {8{be[b]}};
    return bits;
  endfunction

  // ==========================================================================
  // Segment windows
  // ==========================================================================
  // A window with no active element is dropped
  logic               seg_entry;
  logic               window_done;
  logic               drain_valid;
  logic               drain_fire;
  logic               drain_free;
  logic [  VID_W-1:0] drain_id;
  logic [ VREG_W-1:0] drain_reg;
  logic [   VLEN-1:0] drain_data;
  logic [GROUP_B-1:0] drain_be;

  assign seg_entry   = (entry.kind == IT_CHUNK) && seg_chunked(ecmd);
  assign window_done = seg_entry && entry.group && (entry.pos[2:0] == ecmd.nf);

  jv_vlsu_seg_unpack u_seg_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .put_i       (consume && seg_entry && entry.group),
      .piece_i     (entry.pos[2:0]),
      .piece_data_i(group_mem),
      .load_i      (consume && window_done && (entry.be != '0)),
      .base_i      (entry.vreg),
      .be_i        (entry.be),
      .id_i        (ecmd.id),
      .nf_i        (ecmd.nf),
      .regs_log2_i (ecmd.regs_log2),
      .elem_log2_i (ecmd.elem_log2),
      .layout_i    (ecmd.layout),
      .free_o      (drain_free),
      .valid_o     (drain_valid),
      .gnt_i       (drain_fire),
      .id_o        (drain_id),
      .reg_o       (drain_reg),
      .data_o      (drain_data),
      .be_o        (drain_be)
  );

  // ==========================================================================
  // Write-back
  // ==========================================================================
  // Elements of one register gather in the write buffer, which is written
  // when the next element names another register and at the end of the
  // instruction. Unit-stride registers are written straight from the chunks.
  logic               wbuf_valid_q;
  logic [ VREG_W-1:0] wbuf_reg_q;
  logic [   VLEN-1:0] wbuf_data_q;
  logic [GROUP_B-1:0] wbuf_be_q;
  logic [   VLEN-1:0] wbuf_bits_q;
  logic               lw_fire;
  logic               want_write;
  logic [   VLEN-1:0] new_data;
  logic [   VLEN-1:0] new_bits;
  logic [GROUP_B-1:0] new_be;
  logic               need_old;
  logic               old_valid_q;
  logic [   VLEN-1:0] old_q;
  logic               flush;
  logic               write_group;
  logic               entry_fire;
  logic [ VREG_W-1:0] entry_reg;
  logic               sweep;
  logic               mask_merge;
  logic               keep_merge;
  logic [   VLEN-1:0] kept;
  logic [   VLEN-1:0] new_byte_bits;

  // An indexed load may name as destination the lowest registers of a wider
  // index group, or the highest of a narrower one within its destination.
  // Such a register holds the index layout while the load reads it, so every
  // write to it is whole, with the bytes it keeps read back and moved to the
  // data layout. Shared registers the load never writes are rewritten the
  // same way before its end, because the sequencer has retagged them.
  localparam int unsigned DEST_REGS = 8;

  logic [          3:0] shared_count;
  logic [DEST_REGS-1:0] shared;
  logic [DEST_REGS-1:0] shared_done_q;
  logic [DEST_REGS-1:0] shared_left;
  logic [DEST_REGS-1:0] shared_write;
  logic [          2:0] sweep_index;
  logic [          2:0] write_index;

  always_comb begin
    logic [1:0] narrow_log2;
    narrow_log2 = ecmd.elem_log2 - ecmd.idx_log2;
    shared_count = (ecmd.regs_log2 >= narrow_log2) ? (4'd1 << (ecmd.regs_log2 - narrow_log2)) : 4'd1;
    for (int k = 0; k < DEST_REGS; k++) begin
      logic [VREG_W-1:0] above;
      above = ecmd.vd + VREG_W'(k) - ecmd.vs2;
      if (!(ecmd.indexed && !ecmd.store && ecmd.nf == '0 && !ecmd.empty) ||
          (ecmd.idx_log2 == ecmd.elem_log2) || (k >= (1 << ecmd.regs_log2))) begin
        shared[k] = 1'b0;
      end else if (ecmd.idx_log2 > ecmd.elem_log2) begin
        shared[k] = (ecmd.vd == ecmd.vs2);
      end else begin
        shared[k] = ({1'b0, above} < 6'(shared_count));
      end
    end
  end

  assign shared_left = shared & ~shared_done_q;

  always_comb begin
    sweep_index = '0;
    for (int k = DEST_REGS - 1; k >= 0; k--) begin
      if (shared_left[k]) sweep_index = 3'(k);
    end
  end

  always_comb begin
    flush       = 1'b0;
    write_group = 1'b0;
    sweep       = 1'b0;
    consume     = 1'b0;
    if (entry_valid) begin
      unique case (entry.kind)
        IT_ELEM: begin
          if (wbuf_valid_q && wbuf_reg_q != entry.vreg) begin
            flush = 1'b1;
          end else begin
            consume = data_ok;
          end
        end
        IT_CHUNK: begin
          if (seg_entry) begin
            consume = data_ok && (!window_done || drain_free);
          end else if (entry.group) begin
            write_group = data_ok;
            consume     = data_ok && entry_fire;
          end else begin
            consume = data_ok;
          end
        end
        default: begin
          flush   = wbuf_valid_q;
          sweep   = !wbuf_valid_q && (shared_left != '0);
          consume = !flush && !sweep && !drain_valid && lw_take_i;
        end
      endcase
    end
  end

  // A mask-layout write that covers only some bits of its lane bytes reads
  // the register first and keeps its other bits, because the VRF has byte
  // enables only. The read uses the store data port, one cycle ahead.
  always_comb begin
    if (flush) begin
      new_data  = wbuf_data_q;
      new_bits  = wbuf_bits_q;
      new_be    = wbuf_be_q;
      entry_reg = wbuf_reg_q;
    end else if (sweep) begin
      new_data  = '0;
      new_bits  = '0;
      new_be    = '0;
      entry_reg = ecmd.vd + VREG_W'(sweep_index);
    end else begin
      new_data  = mem_to_lane(group_mem, ecmd.layout);
      new_bits  = mem_to_lane(bytes_to_bits(entry.be), EW_1);
      new_be    = be_to_lane(entry.be, ecmd.layout);
      entry_reg = entry.vreg;
    end
  end

  assign write_index   = 3'(entry_reg - ecmd.vd);
  assign shared_write  = (entry_fire && (flush || sweep)) ? (DEST_REGS'(1) << write_index) : '0;
  assign want_write    = flush || write_group || sweep;
  assign mask_merge    = (ecmd.layout == EW_1) && (new_bits != bytes_to_bits(new_be));
  assign keep_merge    = shared[write_index] && (new_be != '1);
  assign need_old      = mask_merge || keep_merge;
  assign new_byte_bits = bytes_to_bits(new_be);
  assign kept          = mem_to_lane(lane_to_mem(old_q, ew_e'({1'b0, ecmd.idx_log2})), ecmd.layout);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shared_done_q <= '0;
    end else if (returned_o) begin
      shared_done_q <= '0;
    end else begin
      shared_done_q <= shared_done_q | shared_write;
    end
  end

  // The drain register of a segment window is older than every entry, so it
  // takes the write port first
  assign old_req_o  = want_write && need_old && !old_valid_q;
  assign old_reg_o  = entry_reg;
  assign lw_req_o   = drain_valid || (want_write && (!need_old || old_valid_q));
  assign lw_fire    = lw_req_o && lw_take_i;
  assign entry_fire = lw_fire && !drain_valid;
  assign drain_fire = lw_fire && drain_valid;
  assign lw_id_o    = drain_valid ? drain_id : ecmd.id;
  assign lw_reg_o   = drain_valid ? drain_reg : entry_reg;

  always_comb begin
    if (drain_valid) begin
      wr_data_o = drain_data;
      wr_be_o   = drain_be;
    end else if (keep_merge) begin
      wr_data_o = (new_data & new_byte_bits) | (kept & ~new_byte_bits);
      wr_be_o   = '1;
    end else if (mask_merge) begin
      wr_data_o = (new_data & new_bits) | (old_q & ~new_bits);
      wr_be_o   = new_be;
    end else begin
      wr_data_o = new_data;
      wr_be_o   = new_be;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      old_valid_q <= 1'b0;
    end else if (old_req_o && old_gnt_i) begin
      old_valid_q <= 1'b1;
    end else if (entry_fire) begin
      old_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (old_req_o && old_gnt_i) begin
      old_q <= old_data_i;
    end
  end

  assign entry_pop    = consume;
  assign tcm_data_pop = consume && needs_data && !entry.remote;
  assign word_pop     = consume && needs_data && entry.remote && (used_q + 1'b1 == word_uses_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wbuf_valid_q <= 1'b0;
      used_q       <= '0;
    end else begin
      if (flush && entry_fire) begin
        wbuf_valid_q <= 1'b0;
      end else if (consume && entry.kind == IT_ELEM && !suppress) begin
        wbuf_valid_q <= 1'b1;
      end
      if (word_pop) begin
        used_q <= '0;
      end else if (consume && needs_data && entry.remote) begin
        used_q <= used_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (consume && entry.kind == IT_ELEM && !suppress) begin
      wbuf_reg_q  <= entry.vreg;
      wbuf_data_q <= (wbuf_valid_q ? wbuf_data_q : '0) | elem_data;
      wbuf_be_q   <= (wbuf_valid_q ? wbuf_be_q : '0) | elem_be;
      wbuf_bits_q <= (wbuf_valid_q ? wbuf_bits_q : '0) | elem_bits;
    end
    if (consume && entry.kind == IT_CHUNK) begin
      prev_chunk_q <= chunk;
    end
  end

  // ==========================================================================
  // Register release of remote unit-stride loads
  // ==========================================================================
  // The sequencer no longer tracks a unit-stride load once sent. Each
  // register is released when the chunk that completes it is written, and
  // the registers never written (below vstart, past vl) at the end. Commands
  // reach this stage in order, so one record of released registers serves.
  logic               light;
  logic [N_VREGS-1:0] released_q;
  logic [N_VREGS-1:0] chunk_rel;
  logic [N_VREGS-1:0] end_rel;

  assign light      = ecmd.row && !ecmd.store && ecmd.remote;
  assign chunk_rel  = (light && write_group && entry_fire) ? (N_VREGS'(1) << entry.vreg) : '0;
  assign end_rel    = (light && returned_o) ? reg_span(ecmd.vd, ecmd.regs_log2) & ~released_q : '0;
  assign wr_rel_o   = chunk_rel;
  assign end_rel_o  = end_rel;
  assign lw_light_o = light;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else if (returned_o) begin
      released_q <= '0;
    end else begin
      released_q <= released_q | chunk_rel;
    end
  end

  assign returned_o = consume && (entry.kind == IT_END);
  assign returned_slot_o = entry.slot;
  assign busy_o          = (op_count != '0) || (tcm_data_count != '0) || (outst_count != '0) ||
                           (ret_count != '0) || word_valid_q || wbuf_valid_q || drain_valid;

  // Both queues are sized so that a push always finds room
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = op_ready ^ tcm_data_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
