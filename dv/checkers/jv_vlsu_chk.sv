// ============================================================================
// jv_vlsu_chk.sv : Bound assertions for jv_vlsu
// ============================================================================

module jv_vlsu_chk
  import jv_vec_pkg::*;
  import jv_vlsu_pkg::N_SLOTS;
  import jv_vlsu_pkg::SLOT_W;
  import jv_vlsu_pkg::ESTIMATE_W;
  import jv_vlsu_pkg::UNSENT_W;
(
    input logic clk_i,
    input logic rst_ni,

    // Commands and completion
    input logic                    cmd_valid,
    input logic                    cmd_ready,
    input logic      [  VID_W-1:0] cmd_id,
    input logic                    cmd_range_ok,
    input vmem_cmd_t               cmd,
    input logic      [N_VREGS-1:0] wr_rel,
    input logic                    done_valid,
    input logic      [  VID_W-1:0] done_id,
    input logic                    chk_valid,
    input logic                    idle,

    // Register grants and VRF ports
    input logic              lw_req,
    input logic              lw_gnt,
    input logic              lw_light,
    input logic              lw_held,
    input logic              sr_req,
    input logic              sr_gnt,
    input logic              ix_req,
    input logic              ix_gnt,
    input logic [VREG_W-1:0] ix_reg,
    input logic              ld_wr_en,
    input logic              st_rd_en,
    input logic              ix_rd_en,
    input logic [VREG_W-1:0] ix_rd_reg,

    // Remote port
    input logic                 mem_req_valid,
    input logic                 mem_req_ready,
    input jv_pkg::op_e          mem_req_op,
    input jv_pkg::size_e        mem_req_size,
    input logic          [31:0] mem_req_addr,
    input logic                 mem_rsp_valid,
    input logic                 mem_rsp_ready,
    input logic                 mem_rsp_last,
    input logic                 unit_head_store,
    input logic          [31:0] unit_head_addr,

    // Bus errors of retired accesses
    input logic bus_err,
    input logic bus_err_store,
    input logic bus_err_more,
    input logic rsp_bus_err,
    input logic late_bus_err,

    // TCM port
    input logic                                     tcm_req_valid,
    input logic                                     tcm_req_ready,
    input jv_pkg::tcm_op_e                          tcm_req_op,
    input logic            [jv_pkg::TCM_ADDR_W-1:0] tcm_req_addr,
    input logic            [                  31:0] tcm_req_wmask,
    input logic                                     tcm_rsp_valid,

    // Issue stage
    input logic              check_fault,
    input logic              issue_load,
    input logic [SLOT_W-1:0] issue_slot,
    input logic              issue_end,
    input logic [  VL_W-1:0] issue_elem,
    input logic              alloc,
    input logic [SLOT_W-1:0] alloc_slot,

    // Check report
    input logic check_valid,
    input logic sr_withdraw,
    input logic fault_held,

    // Remote request throttle
    input logic                                below_limit,
    input logic [UNSENT_W-1:0]                 unsent,
    input logic [         1:0]                 drop,
    input logic [ N_SLOTS-1:0][ESTIMATE_W-1:0] remain,
    input logic [ N_SLOTS-1:0]                 slot_valid,
    input logic [ N_SLOTS-1:0]                 slot_issued,
    input logic                                retire,
    input logic [  SLOT_W-1:0]                 retire_slot
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned DEPTH = REMOTE_OUTST;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  logic             req_fire;
  logic             rsp_done;
  logic [  PTR_W:0] outst_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic             ref_store_q[DEPTH];
  logic [     31:0] ref_addr_q [DEPTH];
  logic [      3:0] tcm_q;
  logic             accept;

  assign req_fire = mem_req_valid && mem_req_ready;
  assign rsp_done = mem_rsp_valid && mem_rsp_ready && mem_rsp_last;
  assign accept   = cmd_valid && cmd_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outst_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      tcm_q    <= '0;
    end else begin
      outst_q <= outst_q + (PTR_W + 1)'(req_fire) - (PTR_W + 1)'(rsp_done);
      if (req_fire) begin
        ref_store_q[wr_ptr_q] <= (mem_req_op == jv_pkg::OP_WRITE);
        ref_addr_q[wr_ptr_q]  <= {mem_req_addr[31:6], 6'd0};
        wr_ptr_q              <= wr_ptr_q + 1'b1;
      end
      if (rsp_done) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      tcm_q <= tcm_q + 4'(tcm_req_valid && tcm_req_ready) - 4'(tcm_rsp_valid);
    end
  end

  // Program order of accepted ids and of the checks owed
  logic [ VID_W-1:0] id_q     [N_SLOTS];
  logic [SLOT_W-1:0] id_wr_q;
  logic [SLOT_W-1:0] id_rd_q;
  logic [  SLOT_W:0] ids_q;
  logic [       3:0] checks_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      id_wr_q  <= '0;
      id_rd_q  <= '0;
      ids_q    <= '0;
      checks_q <= '0;
    end else begin
      if (accept) begin
        id_q[id_wr_q] <= cmd_id;
        id_wr_q       <= id_wr_q + 1'b1;
      end
      if (done_valid) begin
        id_rd_q <= id_rd_q + 1'b1;
      end
      ids_q    <= ids_q + (SLOT_W + 1)'(accept) - (SLOT_W + 1)'(done_valid);
      checks_q <= checks_q + 4'(accept && !cmd_range_ok) - 4'(chk_valid);
    end
  end

  // Registers owed by remote unit-stride loads that passed the range check
  logic [SLOT_W:0] owed_q[N_VREGS];
  logic [N_VREGS-1:0] owed;
  logic untracked;

  assign untracked = !cmd.store && cmd.range_ok &&
                     !(cmd.base[63:32] == '0 && cmd.base[31:16] == jv_pkg::TCM_BASE[31:16]) &&
                     ((cmd.mode inside {VM_WHOLE, VM_MASK}) || (cmd.mode == VM_UNIT && cmd.nf == '0));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int r = 0; r < N_VREGS; r++) owed_q[r] <= '0;
    end else begin
      for (int r = 0; r < N_VREGS; r++) begin
        logic taken;
        taken = accept && untracked && (((r - int'(cmd.vd)) & (N_VREGS - 1)) < int'(cmd.data_regs));
        owed_q[r] <= owed_q[r] + (SLOT_W + 1)'(taken) - (SLOT_W + 1)'(wr_rel[r]);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < N_VREGS; r++) owed[r] = (owed_q[r] != '0);
  end

  // First faulting element of each slot
  logic [N_SLOTS-1:0] faulted_q;
  logic [   VL_W-1:0] fault_elem_q[N_SLOTS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      faulted_q <= '0;
    end else begin
      if (alloc) begin
        faulted_q[alloc_slot] <= 1'b0;
      end
      if (check_fault) begin
        faulted_q[issue_slot]    <= 1'b1;
        fault_elem_q[issue_slot] <= issue_elem;
      end
    end
  end

  // ==========================================================================
  // Remote requests
  // ==========================================================================
  a_outst_max :
  assert property (outst_q <= (PTR_W + 1)'(DEPTH));

  a_rsp_expected :
  assert property (mem_rsp_valid && mem_rsp_ready |-> outst_q != '0);

  a_rsp_in_order :
  assert property (rsp_done |-> unit_head_store == ref_store_q[rd_ptr_q] &&
                                unit_head_addr == ref_addr_q[rd_ptr_q]);

  a_req_stable :
  assert property (mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(
      mem_req_op
  ) && $stable(
      mem_req_size
  ) && $stable(
      mem_req_addr
  ));

  a_tcm_req_stable :
  assert property (tcm_req_valid && !tcm_req_ready |=> tcm_req_valid && $stable(
      tcm_req_op
  ) && $stable(
      tcm_req_addr
  ) && $stable(
      tcm_req_wmask
  ));

  // ==========================================================================
  // Bus errors
  // ==========================================================================
  // The kind of a response-path error comes from the request that the
  // response answers. A late error is always a load's. The two sources can
  // meet only with a store's response, because a load's last beat waits for
  // the word register that the late error is read from.
  logic ref_head_store;

  assign ref_head_store = ref_store_q[rd_ptr_q];

  a_bus_err_store_flagged :
  assert property (bus_err_store |-> bus_err);

  a_bus_err_more_flagged :
  assert property (bus_err_more |-> bus_err);

  a_bus_err_sources :
  assert property (bus_err == $past(rsp_bus_err || late_bus_err));

  a_bus_err_rsp_kind :
  assert property (rsp_bus_err && !late_bus_err |=> bus_err_store == $past(ref_head_store));

  a_bus_err_late_kind :
  assert property (late_bus_err |=> !bus_err_store);

  a_bus_err_more_both :
  assert property (bus_err_more == $past(rsp_bus_err && late_bus_err));

  a_late_no_load_rsp :
  assert property (late_bus_err |-> !(rsp_done && !unit_head_store));

  a_bus_err_more_store :
  assert property (rsp_bus_err && late_bus_err |-> ref_head_store);

  c_bus_err_store :
  cover property (bus_err && bus_err_store);

  c_bus_err_load :
  cover property (bus_err && !bus_err_store);

  c_bus_err_more :
  cover property (bus_err_more);

  // ==========================================================================
  // Grants
  // ==========================================================================
  // A load write, an index read and a store data read are granted in the
  // cycle after their name. A refused write stays named while the unit holds
  // it, and the writes of untracked loads are never refused.
  a_lw_gnt_named :
  assert property (lw_gnt |-> $past(lw_req || lw_held));

  a_ix_gnt_named :
  assert property (ix_gnt |-> $past(ix_req));

  a_sr_gnt_named :
  assert property (sr_gnt |-> $past(sr_req));

  a_lw_light_granted :
  assert property (lw_req && lw_light && !lw_held |=> lw_gnt);

  a_lw_granted :
  assert property (ld_wr_en |-> $past(lw_gnt));

  a_lw_used :
  assert property (lw_gnt |=> ld_wr_en);

  // The lanes read every named store and index register
  a_sr_named :
  assert property (st_rd_en |-> $past(sr_req));

  a_ix_named :
  assert property (ix_rd_en |-> $past(ix_req) && ix_rd_reg == $past(ix_reg));

  a_ix_read :
  assert property (ix_req |=> ix_rd_en);

  // ==========================================================================
  // Faults, completion and idle
  // ==========================================================================
  // Elements at or after a reported fault never reach the issue stage
  a_no_access_after_fault :
  assert property (issue_load && !issue_end && faulted_q[issue_slot] |->
                   issue_elem < fault_elem_q[issue_slot]);

  a_rel_owed :
  assert property ((wr_rel & ~owed) == '0);

  a_rel_idle :
  assert property (idle |-> owed == '0);

  a_done_order :
  assert property (done_valid |-> ids_q != '0 && done_id == id_q[id_rd_q]);

  a_chk_owed :
  assert property (chk_valid |-> checks_q != '0);

  // A held fault is released at retirement, and no other report may wait
  // behind it
  a_fault_held_alone :
  assert property (fault_held |-> !check_valid);

  a_idle_empty :
  assert property (idle |-> outst_q == '0 && tcm_q == '0 && ids_q == '0);

  // ==========================================================================
  // Remote request throttle
  // ==========================================================================
  logic [UNSENT_W-1:0] remain_all;
  logic [UNSENT_W-1:0] remain_unissued;

  always_comb begin
    remain_all      = '0;
    remain_unissued = '0;
    for (int s = 0; s < N_SLOTS; s++) begin
      remain_all = remain_all + UNSENT_W'(remain[s]);
      if (slot_valid[s] && !slot_issued[s]) begin
        remain_unissued = remain_unissued + UNSENT_W'(remain[s]);
      end
    end
  end

  a_unsent_count :
  assert property (unsent == remain_all + UNSENT_W'(drop));

  a_below_limit_bound :
  assert property (below_limit |-> remain_unissued < UNSENT_W'(REMOTE_UNSENT));

  a_retire_issued :
  assert property (retire |-> slot_issued[retire_slot]);

  c_full_outst :
  cover property (outst_q == (PTR_W + 1)'(DEPTH));

  c_chk :
  cover property (chk_valid);

  c_sr_withdraw :
  cover property (sr_withdraw);

endmodule

bind jv_vlsu jv_vlsu_chk u_vlsu_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cmd_valid      (vmem.cmd_valid),
    .cmd_ready      (vmem.cmd_ready),
    .cmd_id         (vmem.cmd.id),
    .cmd_range_ok   (vmem.cmd.range_ok),
    .cmd            (vmem.cmd),
    .wr_rel         (vmem.wr_rel),
    .done_valid     (vmem.done_valid),
    .done_id        (vmem.done_id),
    .chk_valid      (vmem.chk_valid),
    .idle           (vmem.idle),
    .lw_req         (vmem.lw_req),
    .lw_gnt         (vmem.lw_gnt),
    .lw_light       (vmem.lw_light),
    .lw_held        (lw_held),
    .sr_req         (vmem.sr_req),
    .sr_gnt         (vmem.sr_gnt),
    .ix_req         (vmem.ix_req),
    .ix_gnt         (vmem.ix_gnt),
    .ix_reg         (vmem.ix_reg),
    .ld_wr_en       (vrf_ld.wr_en),
    .st_rd_en       (vrf_st.rd_en),
    .ix_rd_en       (vrf_ix.rd_en),
    .ix_rd_reg      (vrf_ix.rd_reg),
    .mem_req_valid  (mem.req_valid),
    .mem_req_ready  (mem.req_ready),
    .mem_req_op     (mem.req_op),
    .mem_req_size   (mem.req_size),
    .mem_req_addr   (mem.req_addr),
    .mem_rsp_valid  (mem.rsp_valid),
    .mem_rsp_ready  (mem.rsp_ready),
    .mem_rsp_last   (mem.rsp_last),
    .unit_head_store(u_ret.head.store),
    .unit_head_addr (u_ret.head.addr),
    .bus_err        (vmem.bus_err),
    .bus_err_store  (vmem.bus_err_store),
    .bus_err_more   (vmem.bus_err_more),
    .rsp_bus_err    (u_ret.rsp_bus_err),
    .late_bus_err   (u_ret.late_bus_err),
    .tcm_req_valid  (tcm.req_valid),
    .tcm_req_ready  (tcm.req_ready),
    .tcm_req_op     (tcm.req_op),
    .tcm_req_addr   (tcm.req_addr),
    .tcm_req_wmask  (tcm.req_wmask),
    .tcm_rsp_valid  (tcm.rsp_valid),
    .check_fault    (u_issue.a_fault),
    .issue_load     (u_issue.a_pass),
    .issue_slot     (u_issue.p_q.slot),
    .issue_end      (u_issue.p_q.kind == jv_vlsu_pkg::IT_END),
    .issue_elem     (u_issue.p_q.elem),
    .alloc          (vmem.cmd_valid && vmem.cmd_ready),
    .alloc_slot     (alloc_ptr_q),
    .check_valid    (check_valid),
    .sr_withdraw    (u_issue.drop_name),
    .fault_held     (held_q),
    .below_limit    (vmem.below_limit),
    .unsent         (unsent_q),
    .drop           (drop_q),
    .remain         (remain_q),
    .slot_valid     (valid_q),
    .slot_issued    (issued_q),
    .retire         (retire),
    .retire_slot    (head_ptr_q)
);
