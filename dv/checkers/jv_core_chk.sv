// ============================================================================
// jv_core_chk.sv : Bound assertions for the scalar core
// ============================================================================

module jv_core_chk
  import jv_pkg::*;
  import jv_core_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,

    // Pipeline
    input logic        d_valid_q,
    input logic        x_valid_q,
    input logic        m_valid_q,
    input logic        w_valid_q,
    input ctrl_t       x_ctrl_q,
    input ctrl_t       m_ctrl_q,
    input ctrl_t       w_ctrl_q,
    input exc_t        w_exc_q,
    input logic        w_retire,
    input logic        w_trap,
    input logic        w_flush,
    input logic        w_go,
    input logic        halted_q,

    // Ports
    input logic        imem_req_valid,
    input logic        imem_req_ready,
    input logic [31:0] imem_req_addr,
    input logic        imem_rsp_valid,
    input logic        imem_rsp_ready,
    input logic [1:0]  imem_rsp_beat,
    input logic        imem_rsp_last,
    input logic        tag_write,
    input logic        tag_row_read,
    input logic        tag_row_capture,
    input logic        tag_ok,
    input logic        f1_read,
    input logic        dmem_req_valid,
    input logic        dmem_req_ready,
    input logic [31:0] dmem_req_addr,
    input op_e         dmem_req_op,
    input logic [63:0] dmem_req_wdata,
    input logic        dmem_rsp_valid,
    input logic        tcm_req_valid,
    input logic        tcm_req_ready,
    input tcm_op_e     tcm_req_op,
    input logic        tcm_rsp_valid,
    input logic        hold_valid,
    input logic        rsp_keep,
    input logic        hold_taken,
    input logic [2:0]  tcm_outstanding,
    input logic        stopped,
    input logic        inval_req,
    input logic        inval_ack,

    // Vector dispatch
    input logic        w_free,
    input logic [63:0] w_pc_q,
    input logic        w_vsent_q,
    input logic        vec_idle,
    input logic        w_irq,
    input logic        vdisp_valid,
    input logic        vdisp_ready,
    input logic [31:0] vdisp_instr,
    input logic        vdisp_range_ok,
    input logic        vdisp_mem_done,
    input logic        vdisp_mem_fault,
    input logic        vdisp_mem_trim,
    input logic        vchk_done_q,
    input logic        vchk_fault_q,
    input logic        vchk_trim_q,
    input logic        vdisp_xres_valid,
    input logic        vdisp_idle,

    // Bus errors
    input logic        buserr,
    input logic [63:0] buserr_addr,
    input logic        vdisp_bus_err,
    input logic        vdisp_bus_err_store,
    input logic        vdisp_bus_err_more,
    input logic [63:0] vdisp_bus_err_addr,
    input logic        csr_write,
    input logic [11:0] csr_addr,
    input logic [63:0] csr_wdata,
    input logic [63:0] csr_rdata,
    input logic        mip_buserr,
    input logic [63:0] buserr_addr_q,
    input logic [1:0]  buserr_kind_q,
    input logic        buserr_overrun_q
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  function automatic logic late(ctrl_t ctrl);
    return (ctrl.mem != MEM_NONE) || ctrl.mul || ctrl.csr || ctrl.vxres;
  endfunction

  // ==========================================================================
  // Retirement
  // ==========================================================================
  a_retire_valid: assert property (w_retire |-> w_valid_q && !w_trap && !halted_q);
  a_trap_valid: assert property (w_trap |-> w_valid_q);
  a_flush_clears: assert property (w_flush |=> !d_valid_q && !x_valid_q && !m_valid_q && !w_valid_q);

  // ==========================================================================
  // Bypass and interlock
  // ==========================================================================
  // A late result is never forwarded from M or W to an instruction in X
  a_no_late_from_m: assert property (
    !(x_valid_q && m_valid_q && m_ctrl_q.rd_we && late(m_ctrl_q) &&
      ((x_ctrl_q.rs1_used && x_ctrl_q.rs1 == m_ctrl_q.rd) ||
       (x_ctrl_q.rs2_used && x_ctrl_q.rs2 == m_ctrl_q.rd)))
  );
  a_no_late_from_w: assert property (
    !(x_valid_q && w_valid_q && w_ctrl_q.rd_we && late(w_ctrl_q) &&
      ((x_ctrl_q.rs1_used && x_ctrl_q.rs1 == w_ctrl_q.rd) ||
       (x_ctrl_q.rs2_used && x_ctrl_q.rs2 == w_ctrl_q.rd)))
  );

  // ==========================================================================
  // No side effect from a faulting or cancelled access
  // ==========================================================================
  a_tcm_write_commits: assert property (
    tcm_req_valid && tcm_req_op != TOP_READ |-> w_valid_q && w_go && !w_exc_q.valid
  );
  a_remote_commits: assert property (dmem_req_valid |-> w_valid_q && w_go && !w_exc_q.valid);

  // ==========================================================================
  // Port handshakes
  // ==========================================================================
  a_imem_hold: assert property (
    imem_req_valid && !imem_req_ready |=> imem_req_valid && $stable(imem_req_addr)
  );
  a_imem_aligned: assert property (imem_req_valid |-> imem_req_addr[5:0] == 6'd0);
  a_dmem_hold: assert property (
    dmem_req_valid && !dmem_req_ready |=>
      dmem_req_valid && $stable(dmem_req_addr) && $stable(dmem_req_op) && $stable(dmem_req_wdata)
  );

  // Refill beats arrive in order
  logic [1:0] beat_expect_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_expect_q <= '0;
    end else if (imem_rsp_valid && imem_rsp_ready) begin
      beat_expect_q <= imem_rsp_last ? 2'd0 : beat_expect_q + 2'd1;
    end
  end

  a_imem_beat_order: assert property (imem_rsp_valid && imem_rsp_ready |-> imem_rsp_beat == beat_expect_q);

  // Tag RAM port: the fill write never meets the row read of its refill, and
  // F1 looks up only a row read for its own address
  a_tag_write_alone: assert property (tag_write |-> !tag_row_read && !tag_row_capture);
  a_tag_row_fresh: assert property (f1_read |-> tag_ok);

  // At most four remote requests outstanding
  logic [3:0] remote_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      remote_count_q <= '0;
    end else begin
      remote_count_q <= remote_count_q + 4'(dmem_req_valid && dmem_req_ready) - 4'(dmem_rsp_valid);
    end
  end

  a_remote_limit: assert property (remote_count_q <= 4'd4);
  a_no_stray_response: assert property (dmem_rsp_valid |-> remote_count_q != 4'd0);

  // TCM responses match requests, and early load data never overwrites a
  // held response that W has not taken
  a_tcm_no_stray: assert property (tcm_rsp_valid |-> tcm_outstanding != 3'd0);
  a_tcm_bound: assert property (tcm_outstanding <= 3'd4);
  a_hold_single: assert property (hold_valid && rsp_keep |-> hold_taken);

  // ==========================================================================
  // Control handshakes
  // ==========================================================================
  a_stopped_quiet: assert property (stopped |-> !dmem_req_valid && !imem_req_valid && remote_count_q == '0);
  a_inval_ack_needs_req: assert property (!inval_req && !inval_ack |=> !inval_ack);
  a_inval_ack_holds: assert property (inval_req && inval_ack |=> inval_ack);

  // ==========================================================================
  // Vector dispatch
  // ==========================================================================
  logic vdisp_fire;
  logic completion;

  assign vdisp_fire = vdisp_valid && vdisp_ready;
  assign completion = vchk_done_q || vchk_fault_q || vchk_trim_q || vdisp_xres_valid;

  // Dispatch only from W, with every older instruction retired without a trap
  a_vdisp_in_w: assert property (
    vdisp_valid |-> w_valid_q && w_go && w_ctrl_q.vec && !w_exc_q.valid && !w_trap && !w_vsent_q
  );
  a_vdisp_hold: assert property (
    vdisp_valid && !vdisp_ready |=> vdisp_valid && $stable(vdisp_instr) && $stable(w_pc_q)
  );
  a_vdisp_range_unit: assert property (vdisp_valid && vdisp_range_ok |-> w_ctrl_q.vrange);

  // Retirement at dispatch, otherwise one completion for the waiting instruction
  a_vdisp_retire: assert property (
    vdisp_fire && !w_ctrl_q.vxres && !(w_ctrl_q.vmem && !vdisp_range_ok) |-> w_retire
  );
  a_vdisp_wait: assert property (
    vdisp_fire && (w_ctrl_q.vxres || (w_ctrl_q.vmem && !vdisp_range_ok)) && !completion |=>
      w_vsent_q
  );
  a_completion_single: assert property (
    $onehot0({vchk_done_q, vchk_fault_q, vchk_trim_q, vdisp_xres_valid})
  );

  // A check result reaches the port only while its instruction waits in W
  a_check_not_at_dispatch: assert property (
    vdisp_mem_done || vdisp_mem_fault || vdisp_mem_trim |-> w_vsent_q
  );
  a_completion_expected: assert property (
    completion |-> w_valid_q && (w_vsent_q || (vdisp_fire && (w_ctrl_q.vxres || w_ctrl_q.vmem)))
  );
  a_xres_for_scalar: assert property (
    vdisp_xres_valid |-> w_ctrl_q.vxres && w_retire
  );
  a_mem_completion_for_memory: assert property (
    vchk_done_q || vchk_fault_q || vchk_trim_q |-> w_ctrl_q.vmem && !w_ctrl_q.vxres
  );
  a_fault_traps: assert property (vchk_fault_q |-> w_trap);

  // Nothing younger retires while a dispatched instruction waits
  a_wait_holds_w: assert property (
    w_vsent_q && !w_free |=> w_vsent_q && $stable(w_pc_q)
  );
  a_wait_no_retire: assert property (w_vsent_q && w_retire |-> completion);
  a_no_trap_completion_lost: assert property (w_vsent_q && w_trap |-> vchk_fault_q);

  // Interrupts and stops wait for the vector unit
  a_irq_idle: assert property (w_irq |-> vec_idle);
  a_stopped_idle: assert property (stopped |-> vdisp_idle);

  // ==========================================================================
  // Bus-error CSRs
  // ==========================================================================
  localparam logic [11:0] CSR_MBUSERRADDR  = 12'h7C0;
  localparam logic [11:0] CSR_MBUSERRCAUSE = 12'h7C1;

  logic [1:0] error_count;
  logic       addr_write;
  logic       cause_write;
  logic       cause_set;
  logic       cause_base_set;
  logic       vector_only;
  logic [1:0] vector_kind;

  assign error_count = 2'(buserr) + 2'(vdisp_bus_err) + 2'(vdisp_bus_err && vdisp_bus_err_more);
  assign addr_write  = csr_write && (csr_addr == CSR_MBUSERRADDR);
  assign cause_write = csr_write && (csr_addr == CSR_MBUSERRCAUSE);
  assign cause_set   = (buserr_kind_q != 2'd0) || buserr_overrun_q;
  assign vector_only = vdisp_bus_err && !buserr;
  assign vector_kind = vdisp_bus_err_store ? 2'd3 : 2'd2;

  // Cause against which this cycle's errors count, after a CSR write
  assign cause_base_set = cause_write ? ((csr_wdata[1:0] != 2'd0) || csr_wdata[8]) : cause_set;

  // Register layout and pending interrupt
  a_buserr_read: assert property (
    csr_addr == CSR_MBUSERRCAUSE |-> csr_rdata == {55'd0, buserr_overrun_q, 6'd0, buserr_kind_q}
  );
  a_buserr_pending: assert property (mip_buserr == cause_set);

  // Later errors set the overrun bit
  a_buserr_overrun: assert property (error_count != 2'd0 && cause_base_set |=> buserr_overrun_q);
  a_buserr_overrun_kept: assert property (buserr_overrun_q && !cause_write |=> buserr_overrun_q);

  // The first error latches its own address and kind
  a_buserr_latch: assert property (
    error_count != 2'd0 && !cause_base_set |=>
      ($past(buserr) && buserr_kind_q == 2'd1 && buserr_addr_q == $past(buserr_addr)) ||
      ($past(vector_only) && buserr_kind_q == $past(vector_kind) &&
       buserr_addr_q == $past(vdisp_bus_err_addr))
  );
  a_buserr_single: assert property (error_count == 2'd1 && !cause_base_set |=> !buserr_overrun_q);
  a_buserr_several: assert property (
    error_count > 2'd1 && !cause_base_set |=> buserr_overrun_q && buserr_kind_q != 2'd0
  );

  // Address and kind change only by a CSR write while the cause is set
  a_buserr_hold: assert property (
    cause_set && !addr_write && !cause_write |=> $stable(buserr_addr_q) && $stable(buserr_kind_q)
  );
  a_buserr_quiet: assert property (
    error_count == 2'd0 && !addr_write && !cause_write |=>
      $stable(buserr_addr_q) && $stable(buserr_kind_q) && $stable(buserr_overrun_q)
  );

endmodule

bind jv_core jv_core_chk u_core_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .d_valid_q     (d_valid_q),
    .x_valid_q     (x_valid_q),
    .m_valid_q     (m_valid_q),
    .w_valid_q     (w_valid_q),
    .x_ctrl_q      (x_ctrl_q),
    .m_ctrl_q      (m_ctrl_q),
    .w_ctrl_q      (w_ctrl_q),
    .w_exc_q       (w_exc_q),
    .w_retire      (w_retire),
    .w_trap        (w_trap),
    .w_flush       (w_flush),
    .w_go          (w_go),
    .halted_q      (halted_q),
    .imem_req_valid(imem.req_valid),
    .imem_req_ready(imem.req_ready),
    .imem_req_addr (imem.req_addr),
    .imem_rsp_valid(imem.rsp_valid),
    .imem_rsp_ready(imem.rsp_ready),
    .imem_rsp_beat (imem.rsp_beat),
    .imem_rsp_last (imem.rsp_last),
    .tag_write     (u_fetch.u_icache.tag_write),
    .tag_row_read  (u_fetch.u_icache.row_read_q),
    .tag_row_capture(u_fetch.u_icache.row_capture_q),
    .tag_ok        (u_fetch.u_icache.tag_ok_q),
    .f1_read       (u_fetch.u_icache.f1_read_i),
    .dmem_req_valid(dmem.req_valid),
    .dmem_req_ready(dmem.req_ready),
    .dmem_req_addr (dmem.req_addr),
    .dmem_req_op   (dmem.req_op),
    .dmem_req_wdata(dmem.req_wdata),
    .dmem_rsp_valid(dmem.rsp_valid),
    .tcm_req_valid (tcm.req_valid),
    .tcm_req_ready (tcm.req_ready),
    .tcm_req_op    (tcm.req_op),
    .tcm_rsp_valid (tcm.rsp_valid),
    .hold_valid    (u_lsu.hold_valid_q),
    .rsp_keep      (u_lsu.rsp_keep),
    .hold_taken    (u_lsu.w_tcm_consumer),
    .tcm_outstanding(u_lsu.tq_count_q),
    .stopped       (tcfg.stopped),
    .inval_req     (tcfg.inval_req),
    .inval_ack     (tcfg.inval_ack),
    .w_free        (w_free),
    .w_pc_q        (w_pc_q),
    .w_vsent_q     (w_vsent_q),
    .vec_idle      (vec_idle),
    .w_irq         (w_irq),
    .vdisp_valid   (vdisp.valid),
    .vdisp_ready   (vdisp.ready),
    .vdisp_instr   (vdisp.instr),
    .vdisp_range_ok(vdisp.range_ok),
    .vdisp_mem_done(vdisp.mem_done),
    .vdisp_mem_fault(vdisp.mem_fault),
    .vdisp_mem_trim(vdisp.mem_trim),
    .vchk_done_q   (vchk_done_q),
    .vchk_fault_q  (vchk_fault_q),
    .vchk_trim_q   (vchk_trim_q),
    .vdisp_xres_valid(vdisp.xres_valid),
    .vdisp_idle    (vdisp.idle),
    .buserr        (buserr),
    .buserr_addr   (buserr_addr),
    .vdisp_bus_err (vdisp.bus_err),
    .vdisp_bus_err_store(vdisp.bus_err_store),
    .vdisp_bus_err_more(vdisp.bus_err_more),
    .vdisp_bus_err_addr(vdisp.bus_err_addr),
    .csr_write     (u_csr.do_write),
    .csr_addr      (u_csr.addr_i),
    .csr_wdata     (u_csr.wdata),
    .csr_rdata     (u_csr.rdata),
    .mip_buserr    (u_csr.mip[16]),
    .buserr_addr_q (u_csr.buserr_addr_q),
    .buserr_kind_q (u_csr.buserr_kind_q),
    .buserr_overrun_q(u_csr.buserr_overrun_q)
);
