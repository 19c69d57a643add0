// ============================================================================
// jv_vlsu_issue.sv : Element checks and request issue
// ============================================================================

module jv_vlsu_issue
  import jv_vec_pkg::*;
  import jv_vlsu_pkg::*;
#(
    parameter int unsigned N_PMP = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input slot_cmd_t cmds_i      [N_SLOTS],
    input logic      alloc_i,
    input slot_t     alloc_slot_i,

    input logic              [N_PMP-1:0][ 7:0] pmp_cfg_i,
    input logic              [N_PMP-1:0][53:0] pmp_addr_i,
    input logic                                priv_m_i,
    // Only the window fields of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input jv_pkg::part_cfg_t                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                item_valid_i,
    output logic                item_ready_o,
    input  item_t               item_i,
    output logic  [N_SLOTS-1:0] stop_o,

    output logic             chk_valid_o,
    output logic             chk_fault_o,
    output logic             chk_trim_o,
    output logic  [VL_W-1:0] chk_vstart_o,
    output logic  [    63:0] chk_addr_o,
    output logic  [     4:0] chk_cause_o,
    output slot_t            chk_slot_o,

    output logic              sr_req_o,
    output logic [ VID_W-1:0] sr_id_o,
    output logic [VREG_W-1:0] sr_reg_o,
    input  logic              sr_gnt_i,
    output logic              st_rd_en_o,
    output logic [VREG_W-1:0] st_rd_reg_o,
    input  logic [  VLEN-1:0] sr_data_i,
    input  logic              old_req_i,
    input  logic [ VID_W-1:0] old_id_i,
    input  logic [VREG_W-1:0] old_reg_i,
    output logic              old_gnt_o,

    output logic                                     tcm_valid_o,
    input  logic                                     tcm_ready_i,
    output jv_pkg::tcm_op_e                          tcm_op_o,
    output logic            [jv_pkg::TCM_ADDR_W-1:0] tcm_addr_o,
    output logic            [              VLEN-1:0] tcm_wdata_o,
    output logic            [           GROUP_B-1:0] tcm_wmask_o,
    input  logic                                     tcm_credit_i,
    output logic                                     tcm_read_issue_o,

    output logic                       mem_valid_o,
    input  logic                       mem_ready_i,
    output jv_pkg::op_e                mem_op_o,
    output jv_pkg::size_e              mem_size_o,
    output logic          [      31:0] mem_addr_o,
    output logic          [WORD_W-1:0] mem_wdata_o,
    output logic          [WORD_B-1:0] mem_wmask_o,
    output logic                       outst_valid_o,
    input  logic                       outst_ready_i,
    output outst_t                     outst_o,

    output logic ret_valid_o,
    input  logic ret_ready_i,
    output ret_t ret_o,

    output logic [N_SLOTS-1:0] issued_o,
    output logic sent_o,
    output slot_t sent_slot_o,
    output logic consumed_o,
    output slot_t consumed_slot_o,
    output logic busy_o
);

  import jv_pkg::*;

  // ==========================================================================
  // Window and PMP check
  // ==========================================================================
  // Each stage reads only some fields of the slot and configuration
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t               pcmd;
  logic      [        2:0] p_size_mask;
  logic                    p_high_zero;
  logic                    p_in_shared;
  logic                    p_in_dram;
  logic                    p_pmp_ok;
  logic      [       27:0] shared_limit;
  logic      [       30:0] dram_limit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    p_in_tcm;
  logic                    p_misaligned;
  logic      [N_SLOTS-1:0] fault_q;

  // Every lane of a group has its own PMP check, because the check only
  // sees the end granules of a range and an NA4 entry can sit inside a
  // group. A group with a failing lane is split and its lanes leave one per
  // cycle, so that the first faulting element is reported.
  logic      [        3:0] p_left;
  logic      [        3:0] p_use;
  logic      [        1:0] p_first;
  logic      [       63:0] p_addr;
  logic                    p_multi;
  logic                    p_split;
  logic                    p_whole;
  logic                    p_load;
  logic      [        3:0] taken_q;
  logic                    split_q;

  assign pcmd        = cmds_i[item_i.slot];
  assign p_size_mask = 3'((4'd1 << pcmd.elem_log2) - 4'd1);
  assign p_left      = (item_i.kind == IT_ELEM) ? (item_i.lanes & ~taken_q) : 4'd0;

  always_comb begin
    p_first = 2'd0;
    for (int k = 3; k >= 0; k--) begin
      if (p_left[k]) p_first = 2'(k);
    end
    p_use = split_q ? (p_left & (4'b0001 << p_first)) : p_left;
  end

  assign p_multi      = (p_use & (p_use - 4'd1)) != '0;
  assign p_addr       = (p_left != '0) ? {item_i.addr[63:5], item_i.offs[p_first]} : item_i.addr;
  assign p_misaligned = (p_addr[2:0] & p_size_mask) != '0;
  assign p_high_zero  = (p_addr[63:32] == '0);

  // Window limits as masks of the offset bits that must be zero
  always_comb begin
    shared_limit = '1;
    for (int b = 0; b < 5; b++) begin
      if (cfg_i.bank_log2 == 3'(b)) begin
        shared_limit = ~((28'd1 << (17 + b)) - 28'd1);
      end
    end
    if (cfg_i.dram_log2 >= 5'd31) begin
      dram_limit = '0;
    end else begin
      dram_limit = ~((31'd1 << cfg_i.dram_log2) - 31'd1);
    end
  end

  assign p_in_tcm = p_high_zero && (p_addr[31:16] == TCM_BASE[31:16]);
  assign p_in_shared = p_high_zero && cfg_i.valid && (p_addr[31:28] == SMEM_BASE[31:28]) &&
                       (cfg_i.bank_log2 <= 3'd4) && ((p_addr[27:0] & shared_limit) == '0);
  assign p_in_dram   = p_high_zero && cfg_i.valid && cfg_i.dram_en && p_addr[31] &&
                       ((p_addr[30:0] & dram_limit) == '0);

  logic [3:0] lane_pmp_ok;

  for (genvar k = 0; k < 4; k++) begin : g_lane_pmp
    logic [63:0] lane_lo;
    logic [63:0] lane_hi;

    assign lane_lo = {item_i.addr[63:5], item_i.offs[k]};
    assign lane_hi = {item_i.addr[63:5], item_i.offs[k][4:3], item_i.offs[k][2:0] | p_size_mask};

    jv_pmp_check #(
        .N_ENTRIES(N_PMP)
    ) u_pmp (
        .cfg_i   (pmp_cfg_i),
        .addr_i  (pmp_addr_i),
        .priv_m_i(priv_m_i),
        .lo_i    (lane_lo),
        .hi_i    (lane_hi),
        .need_r_i(!pcmd.store),
        .need_w_i(pcmd.store),
        .need_x_i(1'b0),
        .ok_o    (lane_pmp_ok[k])
    );
  end

  // Chunks and ends are not checked here, so their result is not used
  assign p_pmp_ok = (p_use == '0) ? lane_pmp_ok[0] : ((lane_pmp_ok | ~p_use) == 4'hF);

  // The results are registered with the item, so that the PMP inputs reach
  // no port and no grant request in the same cycle
  logic  p_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  item_t p_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  p_misaligned_q;
  logic  p_denied_q;
  logic  p_in_tcm_q;
  logic  p_take;
  logic  p_free;

  assign p_free       = !p_valid_q || p_take;
  assign p_split      = p_multi && !p_pmp_ok;
  assign p_whole      = (p_use == p_left);
  assign p_load       = p_free && item_valid_i && !p_split;
  assign item_ready_o = p_free && !p_split && p_whole;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
      taken_q   <= '0;
      split_q   <= 1'b0;
    end else begin
      if (p_free) begin
        p_valid_q <= p_load;
      end
      if (p_load && p_whole) begin
        taken_q <= '0;
        split_q <= 1'b0;
      end else if (p_load) begin
        taken_q <= taken_q | p_use;
      end else if (p_free && item_valid_i && p_split) begin
        split_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_load) begin
      p_q       <= item_i;
      p_q.addr  <= p_addr;
      p_q.lanes <= p_use;
      if (item_i.kind == IT_ELEM) begin
        p_q.elem <= {item_i.elem[VL_W-1:2], p_first};
      end
      p_misaligned_q <= p_misaligned;
      p_denied_q     <= !(p_in_tcm || p_in_shared || p_in_dram) || !p_pmp_ok;
      p_in_tcm_q     <= p_in_tcm;
    end
  end

  // ==========================================================================
  // Fault decision
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t acmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      c_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  item_t     c_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      c_go;
  logic      c_free;
  logic      a_drop;
  logic      a_fault;
  logic      a_probe;
  logic      a_pass;
  logic      a_report_pass;

  logic      p_need_sr;
  logic      to_read;
  logic      queue_any;
  logic      queue_free;

  assign acmd = cmds_i[p_q.slot];
  assign c_free = !c_valid_q || c_go;
  assign a_drop = p_valid_q && (p_q.kind != IT_END) && fault_q[p_q.slot];
  assign a_fault = p_valid_q && !a_drop && (p_q.kind == IT_ELEM) && acmd.check &&
                   (p_misaligned_q || p_denied_q);
  assign a_probe = p_valid_q && !a_drop && !a_fault && p_q.probe && (p_q.kind == IT_ELEM);
  assign p_need_sr = p_valid_q && acmd.store &&
                     (p_q.kind == IT_ELEM || (p_q.kind == IT_CHUNK && p_q.group));
  assign to_read = p_need_sr || queue_any;
  assign a_pass = p_valid_q && !a_drop && !a_fault && !a_probe && (to_read ? queue_free : c_free);
  assign a_report_pass = a_pass && (p_q.kind == IT_END) && acmd.check && !fault_q[p_q.slot];
  assign p_take = a_drop || a_fault || a_probe || a_pass;

  assign stop_o = fault_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_q     <= '0;
      chk_valid_o <= 1'b0;
    end else begin
      if (alloc_i) begin
        fault_q[alloc_slot_i] <= 1'b0;
      end
      if (a_fault) begin
        fault_q[p_q.slot] <= 1'b1;
      end
      chk_valid_o <= a_fault || a_report_pass;
    end
  end

  // Fault-only-first trims vl at any element above zero
  always_ff @(posedge clk_i) begin
    if (a_fault || a_report_pass) begin
      chk_fault_o  <= a_fault && !(acmd.ff && p_q.elem != '0);
      chk_trim_o   <= a_fault && acmd.ff && p_q.elem != '0;
      chk_vstart_o <= p_q.elem;
      chk_addr_o   <= p_q.addr;
      chk_slot_o   <= p_q.slot;
      if (p_misaligned_q) begin
        chk_cause_o <= acmd.store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
      end else begin
        chk_cause_o <= acmd.store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
      end
    end
  end

  // ==========================================================================
  // Store data read
  // ==========================================================================
  // Items that read store data, and every item behind one, wait in the read
  // queue. Reads are named from the name register one per cycle in queue
  // order, and each grant answers the oldest name the sequencer holds. The
  // sequencer names a refused read again from its own copy while sr_req
  // stays high, so the name made in that cycle is not taken and is made
  // again in the next. The lanes register the data, so it reaches
  // sr_data_i in the cycle after the grant, where the issue stage or the
  // queue entry takes it.
  //
  // Merge reads of the return stage go first, because it may hold the
  // oldest instruction. A store read refused while a merge read waits can
  // be waiting on that very load, so sr_req is dropped for a cycle to
  // withdraw it and the merge read is named next.
  localparam int unsigned QUEUE_DEPTH = 2;

  logic  [QUEUE_DEPTH-1:0]            queue_valid_q;
  item_t                              queue_item_q    [QUEUE_DEPTH];
  logic  [QUEUE_DEPTH-1:0]            queue_sr_q;
  logic  [QUEUE_DEPTH-1:0][VID_W-1:0] queue_id_q;
  logic  [QUEUE_DEPTH-1:0]            queue_named_q;
  logic  [QUEUE_DEPTH-1:0]            queue_pending_q;
  logic  [QUEUE_DEPTH-1:0]            queue_arrive_q;
  logic  [QUEUE_DEPTH-1:0]            queue_have_q;
  logic  [QUEUE_DEPTH-1:0][VLEN-1:0]  queue_data_q;

  logic              name_req_q;
  logic              name_old_q;
  logic [VID_W-1:0]  name_id_q;
  logic [VREG_W-1:0] name_reg_q;
  logic              pending_q;
  logic              pending_old_q;
  logic              old_data_q;
  logic              read_en_q;
  logic [VREG_W-1:0] read_reg_q;

  logic  seq_wait;
  logic  accepted;
  logic  drop_name;
  logic  old_want;
  logic  queue_push;
  logic  queue_go;
  logic  head_ready;
  logic  c_load;
  logic  c_fresh_q;
  item_t c_next;

  // Sequencer view
  assign seq_wait  = pending_q && !sr_gnt_i && name_req_q;
  assign accepted  = name_req_q && !seq_wait;
  assign old_want  = old_req_i && !name_old_q && !pending_old_q && !old_data_q;
  assign drop_name = seq_wait && !pending_old_q && old_req_i && !old_data_q;

  // Queue head
  assign queue_any  = (queue_valid_q != '0);
  assign head_ready = !queue_sr_q[0] || queue_have_q[0] || queue_arrive_q[0] ||
                      (queue_pending_q[0] && sr_gnt_i);
  assign queue_go   = queue_valid_q[0] && head_ready && c_free;
  assign queue_free = !queue_valid_q[QUEUE_DEPTH-1] || queue_go;
  assign queue_push = a_pass && to_read;
  assign c_load     = queue_go || (a_pass && !to_read);

  always_comb begin
    c_next = p_q;
    if (p_q.kind == IT_ELEM) begin
      c_next.remote = !p_in_tcm_q;
    end
  end

  // Entry flags move on, then the queue shifts and takes the new item
  logic  [QUEUE_DEPTH-1:0]            step_valid;
  item_t                              step_item    [QUEUE_DEPTH];
  logic  [QUEUE_DEPTH-1:0]            step_sr;
  logic  [QUEUE_DEPTH-1:0][VID_W-1:0] step_id;
  logic  [QUEUE_DEPTH-1:0]            step_named;
  logic  [QUEUE_DEPTH-1:0]            step_pending;
  logic  [QUEUE_DEPTH-1:0]            step_arrive;
  logic  [QUEUE_DEPTH-1:0]            step_have;
  logic  [QUEUE_DEPTH-1:0][VLEN-1:0]  step_data;
  logic  [QUEUE_DEPTH-1:0]            next_valid;
  item_t                              next_item    [QUEUE_DEPTH];
  logic  [QUEUE_DEPTH-1:0]            next_sr;
  logic  [QUEUE_DEPTH-1:0][VID_W-1:0] next_id;
  logic  [QUEUE_DEPTH-1:0]            next_named;
  logic  [QUEUE_DEPTH-1:0]            next_pending;
  logic  [QUEUE_DEPTH-1:0]            next_arrive;
  logic  [QUEUE_DEPTH-1:0]            next_have;
  logic  [QUEUE_DEPTH-1:0][VLEN-1:0]  next_data;
  logic                               pick_valid;
  logic  [VID_W-1:0]                  pick_id;
  logic  [VREG_W-1:0]                 pick_reg;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      step_valid[e]   = queue_valid_q[e];
      step_item[e]    = queue_item_q[e];
      step_sr[e]      = queue_sr_q[e];
      step_id[e]      = queue_id_q[e];
      step_named[e]   = queue_named_q[e] && seq_wait && !drop_name;
      step_pending[e] = (queue_pending_q[e] && seq_wait) || (queue_named_q[e] && accepted);
      step_arrive[e]  = queue_pending_q[e] && sr_gnt_i;
      step_have[e]    = queue_have_q[e] || queue_arrive_q[e];
      step_data[e]    = queue_arrive_q[e] ? sr_data_i : queue_data_q[e];
    end

    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (queue_go && e < QUEUE_DEPTH - 1) begin
        next_valid[e]   = step_valid[e+1];
        next_item[e]    = step_item[e+1];
        next_sr[e]      = step_sr[e+1];
        next_id[e]      = step_id[e+1];
        next_named[e]   = step_named[e+1];
        next_pending[e] = step_pending[e+1];
        next_arrive[e]  = step_arrive[e+1];
        next_have[e]    = step_have[e+1];
        next_data[e]    = step_data[e+1];
      end else if (queue_go) begin
        next_valid[e]   = 1'b0;
        next_item[e]    = step_item[e];
        next_sr[e]      = 1'b0;
        next_id[e]      = step_id[e];
        next_named[e]   = 1'b0;
        next_pending[e] = 1'b0;
        next_arrive[e]  = 1'b0;
        next_have[e]    = 1'b0;
        next_data[e]    = step_data[e];
      end else begin
        next_valid[e]   = step_valid[e];
        next_item[e]    = step_item[e];
        next_sr[e]      = step_sr[e];
        next_id[e]      = step_id[e];
        next_named[e]   = step_named[e];
        next_pending[e] = step_pending[e];
        next_arrive[e]  = step_arrive[e];
        next_have[e]    = step_have[e];
        next_data[e]    = step_data[e];
      end
    end

    if (queue_push) begin
      for (int e = QUEUE_DEPTH - 1; e >= 0; e--) begin
        if (!next_valid[e] && (e == 0 || next_valid[e-1])) begin
          next_valid[e]   = 1'b1;
          next_item[e]    = c_next;
          next_sr[e]      = p_need_sr;
          next_id[e]      = acmd.id;
          next_named[e]   = 1'b0;
          next_pending[e] = 1'b0;
          next_arrive[e]  = 1'b0;
          next_have[e]    = 1'b0;
        end
      end
    end

    // Oldest store read still to be named
    pick_valid = 1'b0;
    pick_id    = '0;
    pick_reg   = '0;
    for (int e = QUEUE_DEPTH - 1; e >= 0; e--) begin
      if (next_valid[e] && next_sr[e] && !next_named[e] && !next_pending[e] && !next_arrive[e] &&
          !next_have[e]) begin
        pick_valid = 1'b1;
        pick_id    = next_id[e];
        pick_reg   = next_item[e].vreg;
      end
    end
  end

  // Name register
  logic                   name_store;
  logic [QUEUE_DEPTH-1:0] name_mark;

  assign name_store = !seq_wait && !old_want && pick_valid;

  always_comb begin
    logic found;
    found     = 1'b0;
    name_mark = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (name_store && !found && next_valid[e] && next_sr[e] && !next_named[e] &&
          !next_pending[e] && !next_arrive[e] && !next_have[e]) begin
        name_mark[e] = 1'b1;
        found        = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_valid_q  <= '0;
      queue_sr_q     <= '0;
      queue_named_q  <= '0;
      queue_pending_q   <= '0;
      queue_arrive_q <= '0;
      queue_have_q   <= '0;
      name_req_q    <= 1'b0;
      name_old_q    <= 1'b0;
      pending_q      <= 1'b0;
      pending_old_q  <= 1'b0;
      old_data_q  <= 1'b0;
      read_en_q     <= 1'b0;
    end else begin
      queue_valid_q  <= next_valid;
      queue_sr_q     <= next_sr;
      queue_named_q  <= next_named | name_mark;
      queue_pending_q   <= next_pending;
      queue_arrive_q <= next_arrive;
      queue_have_q   <= next_have;
      if (drop_name) begin
        name_req_q <= 1'b0;
        name_old_q <= 1'b0;
      end else if (!seq_wait) begin
        name_req_q <= old_want || pick_valid;
        name_old_q <= old_want;
      end
      pending_q     <= name_req_q;
      pending_old_q <= seq_wait ? pending_old_q : (name_req_q && name_old_q);
      old_data_q <= pending_old_q && sr_gnt_i;
      read_en_q    <= name_req_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      queue_item_q[e] <= next_item[e];
      queue_id_q[e]   <= next_id[e];
      queue_data_q[e] <= next_data[e];
    end
    if (!seq_wait) begin
      name_id_q  <= old_want ? old_id_i : pick_id;
      name_reg_q <= old_want ? old_reg_i : pick_reg;
    end
    if (!seq_wait) begin
      read_reg_q <= name_reg_q;
    end
  end

  assign sr_req_o    = name_req_q;
  assign sr_id_o     = name_id_q;
  assign sr_reg_o    = name_reg_q;
  assign st_rd_en_o  = read_en_q;
  assign st_rd_reg_o = read_reg_q;
  assign old_gnt_o   = old_data_q;

  // Issue stage entry
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_fresh_q <= 1'b0;
    end else begin
      if (c_load) begin
        c_valid_q <= 1'b1;
      end else if (c_go) begin
        c_valid_q <= 1'b0;
      end
      c_fresh_q <= queue_go && queue_pending_q[0] && sr_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_q <= queue_go ? queue_item_q[0] : c_next;
    end
  end

  // The lane outputs change with the next read, so the data of an item that
  // waits in the issue stage is kept here
  logic [VLEN-1:0] sr_held_q;
  logic [VLEN-1:0] sr_data;

  always_ff @(posedge clk_i) begin
    if (queue_go && queue_arrive_q[0]) begin
      sr_held_q <= sr_data_i;
    end else if (queue_go && queue_have_q[0]) begin
      sr_held_q <= queue_data_q[0];
    end else if (c_fresh_q) begin
      sr_held_q <= sr_data_i;
    end
  end

  assign sr_data = c_fresh_q ? sr_data_i : sr_held_q;

  // ==========================================================================
  // Store data
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t               icmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    is_store;
  logic      [        2:0] lane_byte;
  logic      [       63:0] mask_value;
  logic      [        7:0] elem_bytes;
  logic      [   VLEN-1:0] elem_data;
  logic      [GROUP_B-1:0] elem_mask;
  logic                    c_multi;
  logic      [   VLEN-1:0] group_mem;
  logic      [GROUP_B-1:0] group_be;
  logic      [GROUP_B-1:0] prev_be;
  logic      [   VLEN-1:0] prev_data_q;
  logic      [GROUP_B-1:0] prev_be_q;
  logic      [   VLEN-1:0] chunk_data;
  logic      [GROUP_B-1:0] chunk_mask;
  logic      [        4:0] offset;

  assign icmd       = cmds_i[c_q.slot];
  assign is_store   = icmd.store;
  assign offset     = icmd.base[4:0];
  assign lane_byte  = 3'(c_q.pos[4:2] << icmd.elem_log2);
  assign elem_bytes = 8'((9'd1 << (4'd1 << icmd.elem_log2)) - 9'd1);

  // A mask-layout element is one byte of mask bits spread over the lanes
  always_comb begin
    mask_value = '0;
    for (int t = 0; t < 8; t++) begin
      mask_value[t] = sr_data[64*(t%4)+2*c_q.pos+(t/4)];
    end
  end

  // Elements of a group in their block. Lanes are placed in order, so a
  // higher element wins where two share an address.
  always_comb begin
    elem_data = '0;
    elem_mask = '0;
    for (int k = 0; k < 4; k++) begin
      logic [63:0] shifted;
      logic [63:0] value;
      shifted = sr_data[64*k+:64] >> {lane_byte, 3'd0};
      for (int b = 0; b < 8; b++) begin
        value[8*b+:8] = elem_bytes[b] ? shifted[8*b+:8] : 8'd0;
      end
      if (icmd.layout == EW_1) begin
        value = mask_value;
      end
      if (c_q.lanes[k]) begin
        for (int b = 0; b < 8; b++) begin
          if (elem_bytes[b]) begin
            elem_data[8*((32'(c_q.offs[k])+b)%GROUP_B)+:8] = value[8*b+:8];
            elem_mask[(32'(c_q.offs[k])+b)%GROUP_B]        = 1'b1;
          end
        end
      end
    end
  end

  assign c_multi   = (c_q.lanes & (c_q.lanes - 4'd1)) != '0;

  // Segment stores write whole pieces of a window packed from its fields
  logic               seg_store;
  logic [   VLEN-1:0] read_mem;
  logic [   VLEN-1:0] seg_piece;
  logic [GROUP_B-1:0] seg_piece_be;

  assign seg_store = (c_q.kind == IT_CHUNK) && seg_chunked(icmd);
  assign read_mem  = lane_to_mem(sr_data, icmd.layout);

  jv_vlsu_seg_pack u_seg_pack (
      .clk_i      (clk_i),
      .step_i     (c_go && is_store && seg_store),
      .read_i     (c_q.group),
      .put_i      (c_q.put),
      .piece_i    (c_q.pos[2:0]),
      .nf_i       (icmd.nf),
      .elem_log2_i(icmd.elem_log2),
      .field_i    (read_mem),
      .field_be_i (c_q.be),
      .piece_o    (seg_piece),
      .piece_be_o (seg_piece_be)
  );

  always_comb begin
    if (seg_store) begin
      group_mem = seg_piece;
      group_be  = seg_piece_be;
    end else begin
      group_mem = c_q.group ? read_mem : '0;
      group_be  = c_q.group ? c_q.be : '0;
    end
  end
  assign prev_be   = c_q.first ? '0 : prev_be_q;

  // Chunk byte i holds register byte i - offset, the bytes below the offset
  // come from the register before
  always_comb begin
    logic [2*VLEN-1:0]    data_pair;
    logic [2*GROUP_B-1:0] mask_pair;
    data_pair  = {group_mem, prev_data_q} << {offset, 3'd0};
    mask_pair  = {group_be, prev_be} << offset;
    chunk_data = VLEN'(data_pair >> VLEN);
    chunk_mask = GROUP_B'(mask_pair >> GROUP_B);
  end

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  logic              is_chunk;
  logic              quiet;
  logic              c_end;
  logic              c_remote;
  logic              c_tcm;
  logic              need_ret;
  logic              res_ok;
  logic [WORD_W-1:0] item_wdata;
  logic [WORD_B-1:0] item_wmask;

  assign is_chunk = (c_q.kind == IT_CHUNK);
  assign c_end = c_valid_q && (c_q.kind == IT_END);
  assign quiet = c_q.phantom || (is_store && (is_chunk ? (chunk_mask == '0) : 1'b0));
  assign c_remote = c_valid_q && !c_end && c_q.remote && !quiet;
  assign c_tcm = c_valid_q && !c_end && !c_q.remote && !quiet;
  assign need_ret = c_valid_q && !is_store;
  assign res_ok = (!need_ret || ret_ready_i) && (!(c_tcm && !is_store) || tcm_credit_i);

  always_comb begin
    if (is_chunk) begin
      item_wdata = {chunk_data, chunk_data};
      item_wmask = c_q.addr[5] ? {chunk_mask, {GROUP_B{1'b0}}} : {{GROUP_B{1'b0}}, chunk_mask};
    end else begin
      item_wdata = {elem_data, elem_data};
      item_wmask = c_q.addr[5] ? {elem_mask, {GROUP_B{1'b0}}} : {{GROUP_B{1'b0}}, elem_mask};
    end
  end

  // ==========================================================================
  // Request registers
  // ==========================================================================
  // Both ports are driven from registers only. Remote items gather in the
  // merge register, which passes to the send register when the next item
  // starts another word. A request enters a port register only when every
  // older request has left the other one, so program order holds across
  // the TCM and the network.
  logic                     t_valid_q;
  slot_t                    t_slot_q;
  tcm_op_e                  t_op_q;
  logic    [TCM_ADDR_W-1:0] t_addr_q;
  logic    [      VLEN-1:0] t_wdata_q;
  logic    [   GROUP_B-1:0] t_wmask_q;
  logic                     t_accept;
  logic                     t_free;

  logic                     g_valid_q;
  slot_t                    g_slot_q;
  logic                     g_store_q;
  logic                     g_check_q;
  logic    [          31:0] g_addr_q;
  size_e                    g_size_q;
  logic    [     USE_W-1:0] g_uses_q;
  logic    [    WORD_W-1:0] g_data_q;
  logic    [    WORD_B-1:0] g_mask_q;
  logic                     same_word;
  logic                     can_merge;
  logic                     g_move;
  logic                     g_free;

  logic                     m_valid_q;
  slot_t                    m_slot_q;
  logic                     m_store_q;
  logic    [          31:0] m_addr_q;
  size_e                    m_size_q;
  logic    [    WORD_W-1:0] m_data_q;
  logic    [    WORD_B-1:0] m_mask_q;
  logic                     m_send;
  logic                     m_free;
  logic                     drained;

  assign t_accept  = t_valid_q && tcm_ready_i;
  assign t_free    = !t_valid_q || t_accept;
  assign m_send    = m_valid_q && mem_ready_i;
  assign m_free    = !m_valid_q || m_send;
  assign same_word = g_valid_q && (g_slot_q == c_q.slot) && (g_addr_q[31:6] == c_q.addr[31:6]);
  assign can_merge = c_remote && same_word && (g_uses_q != '1);
  assign g_move    = g_valid_q && !(can_merge && res_ok) && m_free && t_free && outst_ready_i;
  assign g_free    = !g_valid_q || g_move;
  assign drained   = !g_valid_q && m_free && t_free;

  always_comb begin
    c_go = 1'b0;
    if (c_valid_q && res_ok) begin
      if (c_end) begin
        c_go = 1'b1;
      end else if (c_tcm) begin
        c_go = drained;
      end else if (c_remote) begin
        c_go = can_merge || g_free;
      end else begin
        c_go = 1'b1;
      end
    end
  end

  // A command has issued once its end has left the check stage and neither
  // a later stage nor a port register holds one of its requests, so that
  // the unsent flags clear only when every request is out. The end itself
  // still passes the issue stage for the return queue, but a store is not
  // held for it.
  logic [N_SLOTS-1:0] end_pend_q;

  logic [N_SLOTS-1:0] queue_holds;

  always_comb begin
    queue_holds = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (queue_valid_q[e] && queue_item_q[e].kind != IT_END) begin
        queue_holds[queue_item_q[e].slot] = 1'b1;
      end
    end
    for (int s = 0; s < N_SLOTS; s++) begin
      issued_o[s] = end_pend_q[s] && !queue_holds[s] &&
                    !(c_valid_q && c_q.kind != IT_END && c_q.slot == slot_t'(s)) &&
                    !(g_valid_q && g_slot_q == slot_t'(s)) &&
                    !(m_valid_q && !m_send && m_slot_q == slot_t'(s)) &&
                    !(t_valid_q && !t_accept && t_slot_q == slot_t'(s));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      end_pend_q <= '0;
    end else begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (a_pass && p_q.kind == IT_END && p_q.slot == slot_t'(s)) begin
          end_pend_q[s] <= 1'b1;
        end else if (issued_o[s]) begin
          end_pend_q[s] <= 1'b0;
        end
      end
    end
  end

  // TCM request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
    end else if (c_go && c_tcm) begin
      t_valid_q <= 1'b1;
    end else if (t_accept) begin
      t_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_go && c_tcm) begin
      t_slot_q <= c_q.slot;
      t_op_q   <= is_store ? TOP_WRITE : TOP_READ;
      t_addr_q <= {c_q.addr[TCM_ADDR_W-1:5], 5'd0};
      if (is_store) begin
        t_wdata_q <= is_chunk ? chunk_data : elem_data;
        t_wmask_q <= is_chunk ? chunk_mask : elem_mask;
      end
    end
  end

  assign tcm_valid_o      = t_valid_q;
  assign tcm_op_o         = t_op_q;
  assign tcm_addr_o       = t_addr_q;
  assign tcm_wdata_o      = t_wdata_q;
  assign tcm_wmask_o      = t_wmask_q;
  assign tcm_read_issue_o = c_go && c_tcm && !is_store;

  // Merge register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
    end else if (c_go && c_remote && !can_merge) begin
      g_valid_q <= 1'b1;
    end else if (g_move) begin
      g_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_go && c_remote) begin
      if (can_merge) begin
        g_size_q <= SZ_64;
        g_addr_q <= {g_addr_q[31:6], 6'd0};
        g_uses_q <= g_uses_q + USE_W'(!is_store);
        g_mask_q <= g_mask_q | item_wmask;
        for (int b = 0; b < WORD_B; b++) begin
          if (item_wmask[b]) begin
            g_data_q[8*b+:8] <= item_wdata[8*b+:8];
          end
        end
      end else begin
        g_slot_q  <= c_q.slot;
        g_store_q <= is_store;
        g_check_q <= icmd.check && !is_store;
        g_addr_q  <= (is_chunk || c_multi) ? {c_q.addr[31:6], 6'd0} : c_q.addr[31:0];
        g_size_q  <= (is_chunk || c_multi) ? SZ_64 : size_e'({1'b0, icmd.elem_log2});
        g_uses_q  <= USE_W'(!is_store);
        g_data_q  <= item_wdata;
        g_mask_q  <= is_store ? item_wmask : '0;
      end
    end
  end

  // Send register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else if (g_move) begin
      m_valid_q <= 1'b1;
    end else if (m_send) begin
      m_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (g_move) begin
      m_slot_q  <= g_slot_q;
      m_store_q <= g_store_q;
      m_addr_q  <= g_addr_q;
      m_size_q  <= g_size_q;
      m_data_q  <= g_data_q;
      m_mask_q  <= g_mask_q;
    end
  end

  assign mem_valid_o = m_valid_q;
  assign mem_op_o    = m_store_q ? OP_WRITE : OP_READ;
  assign mem_size_o  = m_size_q;
  assign mem_addr_o  = m_addr_q;
  assign mem_wdata_o = m_data_q;
  assign mem_wmask_o = m_mask_q;

  // The response entry is queued when the request enters the send register,
  // ahead of the send, so the queue stays in request order
  assign outst_valid_o = g_move;
  assign outst_o.store = g_store_q;
  assign outst_o.check = g_check_q;
  assign outst_o.multi = !g_store_q && (g_size_q > SZ_16);
  assign outst_o.chunk = g_addr_q[5:4];
  assign outst_o.uses  = g_store_q ? '0 : g_uses_q;
  assign outst_o.addr  = {g_addr_q[31:6], 6'd0};

  // Store chunks keep the register they read for the next chunk
  always_ff @(posedge clk_i) begin
    if (c_go && is_store && is_chunk) begin
      prev_data_q <= group_mem;
      prev_be_q   <= group_be;
    end
  end

  // ==========================================================================
  // Return entries and progress
  // ==========================================================================
  assign ret_valid_o = c_go && !is_store;
  assign ret_o.slot = c_q.slot;
  assign ret_o.kind = c_q.kind;
  assign ret_o.remote = c_q.remote;
  assign ret_o.phantom = c_q.phantom;
  assign ret_o.offset = c_q.remote ? c_q.addr[5:0] : {1'b0, c_q.addr[4:0]};
  assign ret_o.vreg = c_q.vreg;
  assign ret_o.pos = c_q.pos;
  assign ret_o.group = c_q.group;
  assign ret_o.be = is_chunk ? c_q.be : GROUP_B'({c_q.elem[VL_W-1:2], c_q.lanes, c_q.offs});
  assign sent_o = m_send;
  assign sent_slot_o = m_slot_q;
  assign consumed_o = c_go && (c_q.kind == IT_ELEM);
  assign consumed_slot_o = c_q.slot;
  assign busy_o          = p_valid_q || queue_any || c_valid_q || t_valid_q || g_valid_q ||
                           m_valid_q || (end_pend_q != '0);

endmodule
