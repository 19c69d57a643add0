// ============================================================================
// jv_vlsu.sv : Vector load-store unit
// ============================================================================

module jv_vlsu
  import jv_vec_pkg::*;
  import jv_vlsu_pkg::*;
#(
    parameter int unsigned N_PMP = 8
) (
    input logic clk_i,
    input logic rst_ni,

          jv_vmem_if.lsu            vmem,
          jv_vrf_if.user            vrf_ld,
          jv_vrf_if.user            vrf_st,
          jv_vrf_if.user            vrf_ix,
    input logic          [VLEN-1:0] v0_i,

    jv_mem_if.requester mem,
    jv_tcm_if.requester tcm,

    input logic              [N_PMP-1:0][ 7:0] pmp_cfg_i,
    input logic              [N_PMP-1:0][53:0] pmp_addr_i,
    input logic                                priv_m_i,
    input jv_pkg::part_cfg_t                   cfg_i
);

  import jv_pkg::*;

  // ==========================================================================
  // Command decode
  // ==========================================================================
  vmem_cmd_t                  cmd;
  slot_cmd_t                  decoded;
  logic      [           1:0] elem_log2;
  logic      [           2:0] group_log2;
  logic      [      VL_W-1:0] evl;
  logic      [ESTIMATE_W-1:0] estimate;

  assign cmd = vmem.cmd;

  always_comb begin
    ew_e  layout;
    logic whole;
    logic mask_mode;
    whole     = (cmd.mode == VM_WHOLE);
    mask_mode = (cmd.mode == VM_MASK);
    if (mask_mode) begin
      layout = EW_1;
    end else if (cmd.mode inside {VM_IDX_UNO, VM_IDX_ORD}) begin
      layout = cmd.sew;
    end else begin
      layout = cmd.eew;
    end
    elem_log2         = (layout == EW_1) ? 2'd0 : layout[1:0];
    group_log2        = 3'd5 - 3'(elem_log2);
    evl               = whole ? (VL_W'(cmd.nf) + VL_W'(1)) << group_log2 : cmd.vl;

    decoded           = '0;
    decoded.id        = cmd.id;
    decoded.store     = cmd.store;
    decoded.check     = !cmd.range_ok;
    decoded.ff        = cmd.ff;
    decoded.indexed   = cmd.mode inside {VM_IDX_UNO, VM_IDX_ORD};
    decoded.strided   = (cmd.mode == VM_STRIDED);
    decoded.layout    = layout;
    decoded.elem_log2 = elem_log2;
    decoded.idx_log2  = cmd.eew[1:0];
    decoded.nf        = (whole || mask_mode) ? 3'd0 : cmd.nf;
    unique case (cmd.data_regs)
      4'd2:    decoded.regs_log2 = 2'd1;
      4'd4:    decoded.regs_log2 = 2'd2;
      4'd8:    decoded.regs_log2 = 2'd3;
      default: decoded.regs_log2 = 2'd0;
    endcase
    decoded.vd     = cmd.vd;
    decoded.vs2    = cmd.vs2;
    decoded.vm     = cmd.vm || whole || mask_mode;
    decoded.evl    = evl;
    decoded.vstart = cmd.vstart;
    decoded.empty  = (evl <= cmd.vstart);
    decoded.base   = cmd.base;
    unique case (cmd.mode)
      VM_STRIDED:             decoded.stride = cmd.stride;
      VM_IDX_UNO, VM_IDX_ORD: decoded.stride = '0;
      default:                decoded.stride = (64'(decoded.nf) + 64'd1) << elem_log2;
    endcase
    decoded.row    = cmd.range_ok && (whole || mask_mode || (cmd.mode == VM_UNIT && cmd.nf == '0));
    decoded.remote = !((cmd.base[63:32] == '0) && (cmd.base[31:16] == TCM_BASE[31:16]));
    decoded.g0     = GROUP_IDX_W'(cmd.vstart >> group_log2);
    decoded.glast  = GROUP_IDX_W'((evl - 1'b1) >> group_log2);
  end

  // Remote requests this command may still send. Unit-stride counts its
  // words and drops one per request sent. Every other access starts at one
  // per element and drops one per item issued, a group of up to four
  // elements, TCM items included, so the count is an upper bound until the
  // command has issued. The words of a unit-stride access are counted from
  // its offset in the first word and its length, so that no full-width
  // address add lies on the path to the throttle.
  logic [     5:0] start_offset;
  logic [VL_W+2:0] span_bytes;

  assign start_offset = cmd.base[5:0] + 6'(cmd.vstart << elem_log2);
  assign span_bytes   = (VL_W + 3)'(evl - cmd.vstart) << elem_log2;

  always_comb begin
    if (decoded.empty || (decoded.row && !decoded.remote)) begin
      estimate = '0;
    end else if (decoded.row) begin
      estimate = ESTIMATE_W'(((VL_W + 4)'(start_offset) + (VL_W + 4)'(span_bytes) + (VL_W + 4)'(63)) >> 6);
    end else begin
      estimate = ESTIMATE_W'(13'(evl - cmd.vstart) * 13'({1'b0, decoded.nf} + 4'd1));
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================
  slot_cmd_t                               slots_q       [N_SLOTS];
  logic      [N_SLOTS-1:0][      VLEN-1:0] masks_q;
  logic      [N_SLOTS-1:0]                 valid_q;
  logic      [N_SLOTS-1:0]                 issued_q;
  logic      [N_SLOTS-1:0]                 returned_q;
  logic      [N_SLOTS-1:0][ESTIMATE_W-1:0] remain_q;
  slot_t                                   alloc_ptr_q;
  slot_t                                   head_ptr_q;
  slot_t                                   gen_ptr_q;
  logic      [   SLOT_W:0]                 ungen_q;

  logic                                    accept;
  logic                                    retire;
  logic                                    gen_start;
  logic                                    gen_ready;
  logic                                    gen_busy;
  logic      [N_SLOTS-1:0]                 issued;
  logic                                    returned;
  slot_t                                   returned_slot;
  logic                                    sent;
  slot_t                                   sent_slot;
  logic                                    consumed;
  slot_t                                   consumed_slot;

  logic      [N_SLOTS-1:0]                 release_q;
  logic                                    release_any;
  slot_t                                   release_slot;

  // A slot is taken again only once its remainder has left the throttle count
  assign vmem.cmd_ready = !valid_q[alloc_ptr_q] && !release_q[alloc_ptr_q];
  assign accept = vmem.cmd_valid && vmem.cmd_ready;
  assign retire         = valid_q[head_ptr_q] &&
                          (slots_q[head_ptr_q].store ? issued_q[head_ptr_q] : returned_q[head_ptr_q]);
  assign gen_start = (ungen_q != '0) && gen_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      issued_q    <= '0;
      returned_q  <= '0;
      remain_q    <= '0;
      alloc_ptr_q <= '0;
      head_ptr_q  <= '0;
      gen_ptr_q   <= '0;
      ungen_q     <= '0;
    end else begin
      if (accept) begin
        valid_q[alloc_ptr_q]    <= 1'b1;
        issued_q[alloc_ptr_q]   <= 1'b0;
        returned_q[alloc_ptr_q] <= 1'b0;
        remain_q[alloc_ptr_q]   <= estimate;
        alloc_ptr_q             <= alloc_ptr_q + 1'b1;
      end
      if (retire) begin
        valid_q[head_ptr_q] <= 1'b0;
        head_ptr_q          <= head_ptr_q + 1'b1;
      end
      if (gen_start) begin
        gen_ptr_q <= gen_ptr_q + 1'b1;
      end
      ungen_q <= ungen_q + (SLOT_W + 1)'(accept) - (SLOT_W + 1)'(gen_start);
      if (sent && slots_q[sent_slot].row && remain_q[sent_slot] != '0) begin
        remain_q[sent_slot] <= remain_q[sent_slot] - 1'b1;
      end
      if (consumed && !slots_q[consumed_slot].row && remain_q[consumed_slot] != '0) begin
        remain_q[consumed_slot] <= remain_q[consumed_slot] - 1'b1;
      end
      for (int s = 0; s < N_SLOTS; s++) begin
        if (issued[s]) begin
          issued_q[s] <= 1'b1;
        end
      end
      if (release_any) begin
        remain_q[release_slot] <= '0;
      end
      if (returned) begin
        returned_q[returned_slot] <= 1'b1;
      end
    end
  end

  // The mask is taken with the command
  always_ff @(posedge clk_i) begin
    if (accept) begin
      slots_q[alloc_ptr_q] <= decoded;
      masks_q[alloc_ptr_q] <= mask_linear(v0_i);
    end
  end

  assign vmem.done_valid = retire;
  assign vmem.done_id    = slots_q[head_ptr_q].id;

  // ==========================================================================
  // Order and idle state
  // ==========================================================================
  logic addr_busy;
  logic issue_busy;
  logic ret_busy;
  logic write_busy;

  always_comb begin
    vmem.ld_unsent = 1'b0;
    vmem.st_unsent = 1'b0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (valid_q[s] && !issued_q[s]) begin
        if (slots_q[s].store) begin
          vmem.st_unsent = 1'b1;
        end else begin
          vmem.ld_unsent = 1'b1;
        end
      end
    end
  end

  assign vmem.idle = (valid_q == '0) && !addr_busy && !issue_busy && !ret_busy && !write_busy;

  // ==========================================================================
  // Remote request throttle
  // ==========================================================================
  // unsent_q is the sum of remain_q over all slots. An estimate is added in
  // the cycle of its command, and drops and the remainders of issued commands
  // leave it a cycle late, so the count never falls below the remainders of
  // the commands not yet issued. Commands can issue out of slot order and
  // several in one cycle, so issued slots wait in release_q and leave the
  // count one per cycle.
  logic [  UNSENT_W-1:0] unsent_q;
  logic                  below_limit_q;
  logic [           1:0] drop_q;
  logic                  drop_sent;
  logic                  drop_consumed;
  logic [  UNSENT_W-1:0] unsent_base;
  logic [ESTIMATE_W-1:0] added;
  logic [ESTIMATE_W-1:0] room;

  // A drop in the slot being released is already part of its remainder
  assign drop_sent     = sent && slots_q[sent_slot].row && (remain_q[sent_slot] != '0) &&
                         !(release_any && release_slot == sent_slot);
  assign drop_consumed = consumed && !slots_q[consumed_slot].row &&
                         (remain_q[consumed_slot] != '0) &&
                         !(release_any && release_slot == consumed_slot);

  always_comb begin
    release_any  = (release_q != '0);
    release_slot = '0;
    for (int s = N_SLOTS - 1; s >= 0; s--) begin
      if (release_q[s]) release_slot = slot_t'(s);
    end
  end

  assign unsent_base = unsent_q - UNSENT_W'(drop_q) -
                       (release_any ? UNSENT_W'(remain_q[release_slot]) : '0);
  assign added = accept ? estimate : '0;
  assign room = ESTIMATE_W'(REMOTE_UNSENT) - ESTIMATE_W'(unsent_base);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unsent_q      <= '0;
      below_limit_q <= 1'b1;
      drop_q        <= '0;
      release_q     <= '0;
    end else begin
      unsent_q      <= unsent_base + UNSENT_W'(added);
      below_limit_q <= (unsent_base < UNSENT_W'(REMOTE_UNSENT)) && (added < room);
      drop_q        <= 2'(drop_sent) + 2'(drop_consumed);
      for (int s = 0; s < N_SLOTS; s++) begin
        if (issued[s]) begin
          release_q[s] <= 1'b1;
        end else if (release_any && release_slot == slot_t'(s)) begin
          release_q[s] <= 1'b0;
        end
      end
    end
  end

  assign vmem.below_limit = below_limit_q;

  // ==========================================================================
  // Address generation
  // ==========================================================================
  logic item_valid;
  logic item_ready;
  item_t item;
  logic [N_SLOTS-1:0] stop;
  logic ix_req;
  logic [VID_W-1:0] ix_id;
  logic [VREG_W-1:0] ix_reg;
  logic ix_gnt;
  logic [VLEN-1:0] ix_data;
  logic old_req;
  logic [VREG_W-1:0] old_reg;
  logic old_gnt;
  logic [VID_W-1:0] lw_id;

  jv_vlsu_addr u_addr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(ungen_q != '0),
      .start_slot_i (gen_ptr_q),
      .start_ready_o(gen_ready),
      .busy_o       (gen_busy),
      .cmds_i       (slots_q),
      .masks_i      (masks_q),
      .stop_i       (stop),
      .ix_req_o     (ix_req),
      .ix_id_o      (ix_id),
      .ix_reg_o     (ix_reg),
      .ix_gnt_i     (ix_gnt),
      .ix_data_i    (ix_data),
      .item_valid_o (item_valid),
      .item_ready_i (item_ready),
      .item_o       (item)
  );

  // Idle must not depend on gen_ready, which follows the TCM and NI ready
  assign addr_busy = (ungen_q != '0) || gen_busy || item_valid;

  // ==========================================================================
  // Index registers
  // ==========================================================================
  // Index registers are read into three entries, and address generation is
  // granted from an entry or from the lane data in the cycle it arrives. A
  // read is named a cycle ahead, the lanes read every named register, and
  // the data is kept when the sequencer grants the name. While address
  // generation asks for register r, registers r + 1 and r + 2 are read
  // ahead, which covers the two cycles from name to data, so a register that
  // serves one item still leaves a group per cycle. The entries are cleared
  // when a command starts, and a read still on its way carries the id of
  // its command.
  localparam int unsigned IX_ENTRIES = 3;
  localparam int unsigned IX_WINDOW = 3;

  logic [IX_ENTRIES-1:0]             ixe_valid_q;
  logic [IX_ENTRIES-1:0][ VID_W-1:0] ixe_id_q;
  logic [IX_ENTRIES-1:0][VREG_W-1:0] ixe_reg_q;
  logic [IX_ENTRIES-1:0][  VLEN-1:0] ixe_data_q;
  logic                              ix_rd_q;
  logic [     VID_W-1:0]             ix_rd_id_q;
  logic [    VREG_W-1:0]             ix_rd_reg_q;
  logic                              ix_fill_q;
  logic [     VID_W-1:0]             ix_fill_id_q;
  logic [    VREG_W-1:0]             ix_fill_reg_q;
  logic [     VID_W-1:0]             ix_cur_id_q;
  logic [    VREG_W-1:0]             ix_cur_reg_q;
  logic [IX_ENTRIES-1:0]             ixe_hit;
  logic                              ix_fill_hit;
  logic [ IX_WINDOW-1:0]             ix_window_known;
  logic [     VID_W-1:0]             ix_cur_id;
  logic [    VREG_W-1:0]             ix_cur_reg;
  logic [IX_ENTRIES-1:0]             ixe_kept;
  logic [IX_ENTRIES-1:0]             ix_victim;
  logic                              ix_keep_fill;

  // Held in an entry or on its way to one
  function automatic logic ix_known(logic [VID_W-1:0] id, logic [VREG_W-1:0] register);
    logic known;
    known = (ix_rd_q && ix_rd_id_q == id && ix_rd_reg_q == register) ||
            (ix_fill_q && ix_fill_id_q == id && ix_fill_reg_q == register);
    for (int e = 0; e < IX_ENTRIES; e++) begin
      known |= ixe_valid_q[e] && ixe_id_q[e] == id && ixe_reg_q[e] == register;
    end
    return known;
  endfunction

  function automatic logic ix_in_window(logic [VID_W-1:0] id, logic [VREG_W-1:0] register);
    logic [VREG_W-1:0] ahead;
    ahead = register - ix_cur_reg;
    return (id == ix_cur_id) && ({1'b0, ahead} < (VREG_W + 1)'(IX_WINDOW));
  endfunction

  // Grant and data
  always_comb begin
    for (int e = 0; e < IX_ENTRIES; e++) begin
      ixe_hit[e] = ixe_valid_q[e] && ixe_id_q[e] == ix_id && ixe_reg_q[e] == ix_reg;
    end
    ix_fill_hit = ix_fill_q && ix_fill_id_q == ix_id && ix_fill_reg_q == ix_reg;
    ix_data     = ix_fill_hit ? vrf_ix.rd_data : '0;
    for (int e = 0; e < IX_ENTRIES; e++) begin
      ix_data |= ixe_hit[e] ? ixe_data_q[e] : '0;
    end
  end

  assign ix_gnt = ix_req && (ix_fill_hit || (ixe_hit != '0));

  // Reads named, the demand read first
  always_comb begin
    for (int k = 0; k < IX_WINDOW; k++) begin
      ix_window_known[k] = ix_known(ix_id, ix_reg + VREG_W'(k));
    end
    vmem.ix_reg = ix_reg;
    for (int k = IX_WINDOW - 1; k >= 0; k--) begin
      if (!ix_window_known[k]) vmem.ix_reg = ix_reg + VREG_W'(k);
    end
  end

  assign vmem.ix_req   = ix_req && (ix_window_known != '1);
  assign vmem.ix_id    = ix_id;
  assign vrf_ix.rd_en  = ix_rd_q;
  assign vrf_ix.rd_reg = ix_rd_reg_q;

  // Window of the register asked for, or of the last one while none is
  assign ix_cur_id  = ix_req ? ix_id : ix_cur_id_q;
  assign ix_cur_reg = ix_req ? ix_reg : ix_cur_reg_q;

  // A fill goes to an entry outside the window. Entries in the window hold
  // other registers of it, so one is always left.
  always_comb begin
    logic found;
    found     = 1'b0;
    ix_victim = '0;
    for (int e = 0; e < IX_ENTRIES; e++) begin
      ixe_kept[e] = ixe_valid_q[e] && ix_in_window(ixe_id_q[e], ixe_reg_q[e]);
      if (!ixe_kept[e] && !found) begin
        ix_victim[e] = 1'b1;
        found        = 1'b1;
      end
    end
  end

  assign ix_keep_fill = ix_fill_q && ix_in_window(ix_fill_id_q, ix_fill_reg_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ixe_valid_q  <= '0;
      ix_rd_q      <= 1'b0;
      ix_fill_q    <= 1'b0;
      ix_cur_id_q  <= '0;
      ix_cur_reg_q <= '0;
    end else begin
      ix_rd_q   <= vmem.ix_req;
      ix_fill_q <= ix_rd_q && vmem.ix_gnt;
      if (ix_req) begin
        ix_cur_id_q  <= ix_id;
        ix_cur_reg_q <= ix_reg;
      end
      if (gen_start) begin
        ixe_valid_q <= '0;
      end else if (ix_keep_fill) begin
        ixe_valid_q <= ixe_valid_q | ix_victim;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ix_rd_id_q    <= vmem.ix_id;
    ix_rd_reg_q   <= vmem.ix_reg;
    ix_fill_id_q  <= ix_rd_id_q;
    ix_fill_reg_q <= ix_rd_reg_q;
    for (int e = 0; e < IX_ENTRIES; e++) begin
      if (ix_keep_fill && ix_victim[e]) begin
        ixe_id_q[e]   <= ix_fill_id_q;
        ixe_reg_q[e]  <= ix_fill_reg_q;
        ixe_data_q[e] <= vrf_ix.rd_data;
      end
    end
  end

  // ==========================================================================
  // Checks and issue
  // ==========================================================================
  logic              ret_valid;
  logic              ret_ready;
  ret_t              ret_entry;
  logic              outst_valid;
  logic              outst_ready;
  outst_t            outst;
  logic              tcm_credit;
  logic              tcm_read_issue;
  logic              tcm_accept;
  logic   [    31:0] mem_addr;
  logic              check_valid;
  logic              check_fault;
  logic              check_trim;
  logic   [VL_W-1:0] check_vstart;
  logic   [    63:0] check_addr;
  logic   [     4:0] check_cause;
  slot_t             check_slot;

  jv_vlsu_issue #(
      .N_PMP(N_PMP)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmds_i          (slots_q),
      .alloc_i         (accept),
      .alloc_slot_i    (alloc_ptr_q),
      .pmp_cfg_i       (pmp_cfg_i),
      .pmp_addr_i      (pmp_addr_i),
      .priv_m_i        (priv_m_i),
      .cfg_i           (cfg_i),
      .item_valid_i    (item_valid),
      .item_ready_o    (item_ready),
      .item_i          (item),
      .stop_o          (stop),
      .chk_valid_o     (check_valid),
      .chk_fault_o     (check_fault),
      .chk_trim_o      (check_trim),
      .chk_vstart_o    (check_vstart),
      .chk_addr_o      (check_addr),
      .chk_cause_o     (check_cause),
      .chk_slot_o      (check_slot),
      .sr_req_o        (vmem.sr_req),
      .sr_id_o         (vmem.sr_id),
      .sr_reg_o        (vmem.sr_reg),
      .sr_gnt_i        (vmem.sr_gnt),
      .st_rd_en_o      (vrf_st.rd_en),
      .st_rd_reg_o     (vrf_st.rd_reg),
      .sr_data_i       (vrf_st.rd_data),
      .old_req_i       (old_req),
      .old_id_i        (lw_id),
      .old_reg_i       (old_reg),
      .old_gnt_o       (old_gnt),
      .tcm_valid_o     (tcm.req_valid),
      .tcm_ready_i     (tcm.req_ready),
      .tcm_op_o        (tcm.req_op),
      .tcm_addr_o      (tcm.req_addr),
      .tcm_wdata_o     (tcm.req_wdata),
      .tcm_wmask_o     (tcm.req_wmask),
      .tcm_credit_i    (tcm_credit),
      .tcm_read_issue_o(tcm_read_issue),
      .mem_valid_o     (mem.req_valid),
      .mem_ready_i     (mem.req_ready),
      .mem_op_o        (mem.req_op),
      .mem_size_o      (mem.req_size),
      .mem_addr_o      (mem_addr),
      .mem_wdata_o     (mem.req_wdata),
      .mem_wmask_o     (mem.req_wmask),
      .outst_valid_o   (outst_valid),
      .outst_ready_i   (outst_ready),
      .outst_o         (outst),
      .ret_valid_o     (ret_valid),
      .ret_ready_i     (ret_ready),
      .ret_o           (ret_entry),
      .issued_o        (issued),
      .sent_o          (sent),
      .sent_slot_o     (sent_slot),
      .consumed_o      (consumed),
      .consumed_slot_o (consumed_slot),
      .busy_o          (issue_busy)
  );

  // ==========================================================================
  // Check report
  // ==========================================================================
  // A fault is held until its instruction retires, so that the elements
  // below it are in the VRF when the core traps and the id is released.
  // Passes and trims are reported at once. No younger checked command can
  // arrive meanwhile, because the core holds it until the report. An error
  // response consumed before the report turns it into a fault, or a trim for
  // fault-only-first, at its element. One consumed later is a bus error.
  logic                held_q;
  slot_t               held_slot_q;
  logic  [   VL_W-1:0] held_vstart_q;
  logic  [       63:0] held_addr_q;
  logic  [        4:0] held_cause_q;
  logic                held_release;

  logic                late_valid;
  slot_t               late_slot;
  logic  [   VL_W-1:0] late_elem;
  logic  [       31:0] late_addr;
  logic                late_q;
  slot_t               late_slot_q;
  logic  [   VL_W-1:0] late_elem_q;
  logic  [       31:0] late_addr_q;
  logic                late_stored;
  logic                late_now;
  logic  [   VL_W-1:0] report_late_elem;
  logic  [       31:0] report_late_addr;
  logic                report_late_trim;
  logic  [N_SLOTS-1:0] reported_q;

  logic                report_fault;
  logic                report_trim;
  logic  [   VL_W-1:0] report_vstart;
  logic  [       63:0] report_addr;
  logic  [        4:0] report_cause;

  assign late_stored      = late_q && (late_slot_q == check_slot);
  assign late_now         = late_stored || (late_valid && (late_slot == check_slot));
  assign report_late_elem = late_stored ? late_elem_q : late_elem;
  assign report_late_addr = late_stored ? late_addr_q : late_addr;
  assign report_late_trim = slots_q[check_slot].ff && (report_late_elem != '0);

  always_comb begin
    if (late_now) begin
      report_fault  = !report_late_trim;
      report_trim   = report_late_trim;
      report_vstart = report_late_elem;
      report_addr   = {32'd0, report_late_addr};
      report_cause  = CAUSE_LOAD_FAULT;
    end else begin
      report_fault  = check_fault;
      report_trim   = check_trim;
      report_vstart = check_vstart;
      report_addr   = check_addr;
      report_cause  = check_cause;
    end
  end

  assign held_release = held_q && retire && (head_ptr_q == held_slot_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      late_q     <= 1'b0;
      reported_q <= '0;
    end else begin
      if (check_valid && report_fault) begin
        held_q <= 1'b1;
      end else if (held_release) begin
        held_q <= 1'b0;
      end
      if (check_valid && late_now) begin
        late_q <= 1'b0;
      end else if (late_valid && !late_q) begin
        late_q <= 1'b1;
      end
      if (accept) begin
        reported_q[alloc_ptr_q] <= 1'b0;
      end
      if (check_valid) begin
        reported_q[check_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid && report_fault) begin
      held_slot_q   <= check_slot;
      held_vstart_q <= report_vstart;
      held_addr_q   <= report_addr;
      held_cause_q  <= report_cause;
    end
    if (late_valid && !late_q) begin
      late_slot_q <= late_slot;
      late_elem_q <= late_elem;
      late_addr_q <= late_addr;
    end
  end

  // The report leaves a register, a cycle after the check or the retire
  logic            out_valid_q;
  logic            out_fault_q;
  logic            out_trim_q;
  logic [VL_W-1:0] out_vstart_q;
  logic [    63:0] out_addr_q;
  logic [     4:0] out_cause_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= held_release || (check_valid && !report_fault);
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_release || check_valid) begin
      out_fault_q  <= held_release;
      out_trim_q   <= !held_release && report_trim;
      out_vstart_q <= held_release ? held_vstart_q : report_vstart;
      out_addr_q   <= held_release ? held_addr_q : report_addr;
      out_cause_q  <= held_release ? held_cause_q : report_cause;
    end
  end

  assign vmem.chk_valid  = out_valid_q;
  assign vmem.chk_fault  = out_fault_q;
  assign vmem.chk_trim   = out_trim_q;
  assign vmem.chk_vstart = out_vstart_q;
  assign vmem.chk_addr   = out_addr_q;
  assign vmem.chk_cause  = out_cause_q;

  assign mem.req_addr = PADDR_W'(mem_addr);
  assign tcm.req_size = SZ_32;
  assign tcm_accept   = tcm.req_valid && tcm.req_ready;

  // ==========================================================================
  // Responses and write-back
  // ==========================================================================
  logic               lw_req;
  logic [ VREG_W-1:0] lw_reg;
  logic               lw_light;
  logic               lw_take;
  logic               lw_held;
  logic               ret_end;
  slot_t              ret_end_slot;
  logic [   VLEN-1:0] lw_data;
  logic [GROUP_B-1:0] lw_be;
  logic [N_VREGS-1:0] lw_rel;
  logic [N_VREGS-1:0] end_rel;

  jv_vlsu_ret u_ret (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmds_i          (slots_q),
      .ret_valid_i     (ret_valid),
      .ret_ready_o     (ret_ready),
      .ret_i           (ret_entry),
      .tcm_accept_i    (tcm_accept),
      .tcm_read_i      (tcm.req_op == TOP_READ),
      .tcm_read_issue_i(tcm_read_issue),
      .tcm_rsp_valid_i (tcm.rsp_valid),
      .tcm_rsp_data_i  (tcm.rsp_rdata),
      .tcm_credit_o    (tcm_credit),
      .outst_valid_i   (outst_valid),
      .outst_ready_o   (outst_ready),
      .outst_i         (outst),
      .rsp_valid_i     (mem.rsp_valid),
      .rsp_ready_o     (mem.rsp_ready),
      .rsp_status_i    (mem.rsp_status),
      .rsp_beat_i      (mem.rsp_beat),
      .rsp_last_i      (mem.rsp_last),
      .rsp_data_i      (mem.rsp_data),
      .lw_req_o        (lw_req),
      .lw_id_o         (lw_id),
      .lw_reg_o        (lw_reg),
      .lw_take_i       (lw_take),
      .wr_data_o       (lw_data),
      .wr_be_o         (lw_be),
      .old_req_o       (old_req),
      .old_reg_o       (old_reg),
      .old_gnt_i       (old_gnt),
      .old_data_i      (vrf_st.rd_data),
      .returned_o      (ret_end),
      .returned_slot_o (ret_end_slot),
      .wr_rel_o        (lw_rel),
      .end_rel_o       (end_rel),
      .lw_light_o      (lw_light),
      .reported_i      (reported_q),
      .late_valid_o    (late_valid),
      .late_slot_o     (late_slot),
      .late_elem_o     (late_elem),
      .late_addr_o     (late_addr),
      .bus_err_o       (vmem.bus_err),
      .bus_err_store_o (vmem.bus_err_store),
      .bus_err_more_o  (vmem.bus_err_more),
      .bus_err_addr_o  (vmem.bus_err_addr),
      .busy_o          (ret_busy)
  );

  // A load write moves from the return stage into the name register, which
  // names it to the sequencer, and then into the grant register, where its
  // grant arrives a cycle later. The sequencer asks again for a refused
  // write from its own copy, so the name made meanwhile is not taken and
  // the name register holds. The return stage hands over a write whenever
  // the name register is free in the next cycle.
  //
  // The end of a load follows its last write through the name register as
  // a marker that names nothing, so the load returns in the cycle that its
  // last write reaches the lanes and the return stage keeps its rate.
  logic               nm_valid_q;
  logic               nm_end_q;
  slot_t              nm_slot_q;
  logic [N_VREGS-1:0] nm_end_rel_q;
  logic [  VID_W-1:0] nm_id_q;
  logic [ VREG_W-1:0] nm_reg_q;
  logic               nm_light_q;
  logic               nm_rel_q;
  logic [   VLEN-1:0] nm_data_q;
  logic [GROUP_B-1:0] nm_be_q;
  logic               grant_valid_q;
  logic [ VREG_W-1:0] grant_reg_q;
  logic               grant_rel_q;
  logic [   VLEN-1:0] grant_data_q;
  logic [GROUP_B-1:0] grant_be_q;
  logic               lw_accept;
  logic               lw_granted;

  assign lw_held       = grant_valid_q && !vmem.lw_gnt;
  assign lw_granted    = grant_valid_q && vmem.lw_gnt;
  assign lw_accept     = nm_valid_q && !lw_held;
  assign lw_take       = !nm_valid_q || lw_accept;
  assign returned      = lw_accept && nm_end_q;
  assign returned_slot = nm_slot_q;

  assign vmem.lw_req   = nm_valid_q && !nm_end_q;
  assign vmem.lw_id    = nm_id_q;
  assign vmem.lw_reg   = nm_reg_q;
  assign vmem.lw_light = nm_light_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nm_valid_q    <= 1'b0;
      nm_end_q      <= 1'b0;
      grant_valid_q <= 1'b0;
    end else begin
      if (lw_take) begin
        nm_valid_q <= lw_req || ret_end;
        nm_end_q   <= ret_end;
      end
      if (lw_accept && !nm_end_q) begin
        grant_valid_q <= 1'b1;
      end else if (lw_granted) begin
        grant_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lw_req && lw_take) begin
      nm_id_q    <= lw_id;
      nm_reg_q   <= lw_reg;
      nm_light_q <= lw_light;
      nm_rel_q   <= (lw_rel != '0);
      nm_data_q  <= lw_data;
      nm_be_q    <= lw_be;
    end
    if (ret_end && lw_take) begin
      nm_slot_q    <= ret_end_slot;
      nm_end_rel_q <= end_rel;
    end
    if (lw_accept && !nm_end_q) begin
      grant_reg_q  <= nm_reg_q;
      grant_rel_q  <= nm_rel_q;
      grant_data_q <= nm_data_q;
      grant_be_q   <= nm_be_q;
    end
  end

  // The granted write reaches the lanes from the write register, a cycle
  // after its grant, together with the release of a register that a
  // unit-stride load completes. Registers released at the end of the load,
  // which it never writes, come out with its done.
  logic               ld_wr_q;
  logic [ VREG_W-1:0] ld_reg_q;
  logic [   VLEN-1:0] ld_data_q;
  logic [GROUP_B-1:0] ld_be_q;
  logic [N_VREGS-1:0] ld_rel_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ld_wr_q  <= 1'b0;
      ld_rel_q <= '0;
    end else begin
      ld_wr_q  <= lw_granted;
      ld_rel_q <= ((lw_granted && grant_rel_q) ? (N_VREGS'(1) << grant_reg_q) : '0) |
                  (returned ? nm_end_rel_q : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (lw_granted) begin
      ld_reg_q  <= grant_reg_q;
      ld_data_q <= grant_data_q;
      ld_be_q   <= grant_be_q;
    end
  end

  assign write_busy     = nm_valid_q || grant_valid_q || ld_wr_q;
  assign vrf_ld.wr_en   = ld_wr_q;
  assign vrf_ld.wr_reg  = ld_reg_q;
  assign vrf_ld.wr_data = ld_data_q;
  assign vrf_ld.wr_be   = ld_be_q;
  assign vmem.wr_rel    = ld_rel_q;

  // The load port only writes and the store and index ports only read
  assign vrf_ld.rd_en   = 1'b0;
  assign vrf_ld.rd_reg  = '0;
  assign vrf_st.wr_en   = 1'b0;
  assign vrf_st.wr_reg  = '0;
  assign vrf_st.wr_data = '0;
  assign vrf_st.wr_be   = '0;
  assign vrf_ix.wr_en   = 1'b0;
  assign vrf_ix.wr_reg  = '0;
  assign vrf_ix.wr_data = '0;
  assign vrf_ix.wr_be   = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{vrf_ld.rd_data, cmd.pc, cmd.idx_regs, cmd.vl[VL_W-1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
