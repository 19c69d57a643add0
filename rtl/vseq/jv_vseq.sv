// ============================================================================
// jv_vseq.sv : Vector sequencer
// ============================================================================

module jv_vseq
  import jv_vec_pkg::*;
  import jv_vseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    jv_vdisp_if.vec  disp,
    jv_varith_if.seq arith,
    jv_vmem_if.seq   vmem,
    jv_vxl_if.seq    vxl
);

  // ==========================================================================
  // Dispatch queue and layout tags
  // ==========================================================================
  logic                     alloc;
  logic                     alloc_room;
  logic                     noop_check;
  logic                     alloc_post;
  logic      [   VID_W-1:0] alloc_id;
  // The no-op and legality flags are used inside the queue only
  /* verilator lint_off UNUSEDSIGNAL */
  vinstr_t                  alloc_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ N_VREGS-1:0] alloc_relayout;
  logic                     rl_valid;
  relayout_t                rl_head;
  logic                     rl_pop;
  logic                     queue_empty;
  logic      [SB_DEPTH-1:0] entry_valid;
  logic      [SB_DEPTH-1:0] entry_taken;
  logic      [SB_DEPTH-1:0] entry_light;
  logic      [SB_DEPTH-1:0] entry_sent;
  logic                     stage_load;
  logic                     stage_store;
  logic                     rl_done;
  logic      [   VID_W-1:0] rl_done_id;
  logic      [  VREG_W-1:0] rl_done_reg;

  jv_vseq_queue u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .disp_valid_i    (disp.valid),
      .disp_ready_o    (disp.ready),
      .disp_instr_i    (disp.instr),
      .disp_vtype_i    (disp.vtype[4:0]),
      .disp_vl_i       (disp.vl),
      .disp_vstart_i   (disp.vstart),
      .disp_vxrm_i     (disp.vxrm),
      .disp_rs1_i      (disp.rs1),
      .disp_rs2_i      (disp.rs2),
      .disp_range_ok_i (disp.range_ok),
      .entry_busy_i    (entry_valid),
      .entry_taken_i   (entry_taken),
      .alloc_room_i    (alloc_room),
      .alloc_o         (alloc),
      .alloc_id_o      (alloc_id),
      .alloc_instr_o   (alloc_instr),
      .alloc_relayout_o(alloc_relayout),
      .alloc_check_o   (noop_check),
      .alloc_post_o    (alloc_post),
      .rl_valid_o      (rl_valid),
      .rl_head_o       (rl_head),
      .rl_pop_i        (rl_pop),
      .rl_done_i       (rl_done),
      .rl_done_id_i    (rl_done_id),
      .rl_done_reg_i   (rl_done_reg),
      .stage_load_o    (stage_load),
      .stage_store_o   (stage_store),
      .empty_o         (queue_empty)
  );

  // ==========================================================================
  // Operands in program order
  // ==========================================================================
  // Arithmetic and cross-lane instructions issue in program order among
  // themselves, as do memory instructions, so their operands wait in two
  // queues and the scoreboard keeps only what the hazard masks need. The
  // head of each queue is the oldest unissued instruction of its group. Its
  // id waits in a small FIFO of its own, so the id selects the scoreboard
  // views early in the cycle.
  localparam int unsigned OP_DEPTH = 4;

  ventry_t             alloc_entry;
  varith_t             alloc_arith;
  vmemop_t             alloc_mem;
  logic                alloc_is_mem;
  logic                alloc_check;
  logic                arith_room;
  logic                mem_room;
  varith_t             arith_head;
  vmemop_t             mem_head;
  logic                arith_pop;
  logic                arith_fire;
  logic                arith_fire_last;
  logic                xl_fire;
  logic                mem_fire;
  logic                mem_light;

  logic                arith_sel_valid;
  logic    [VID_W-1:0] arith_sel;
  logic                mem_sel_valid;
  logic    [VID_W-1:0] mem_sel;

  assign alloc_is_mem = alloc_instr.cls inside {CL_LOAD, CL_STORE};
  assign alloc_room   = alloc_is_mem ? mem_room : arith_room;
  assign alloc_check  = alloc_is_mem && !alloc_instr.range_ok;

  always_comb begin
    alloc_entry.cls      = alloc_instr.cls;
    alloc_entry.src1     = span_of(alloc_instr.src1);
    alloc_entry.src2     = span_of(alloc_instr.src2);
    alloc_entry.srcd     = span_of(alloc_instr.srcd);
    alloc_entry.dst      = span_of(alloc_instr.dst);
    alloc_entry.v0_rd    = alloc_instr.v0_rd;
    alloc_entry.chain_wr = alloc_instr.chain_wr;
    alloc_entry.sh1      = alloc_instr.sh1;
    alloc_entry.sh2      = alloc_instr.sh2;
    alloc_entry.shd      = alloc_instr.shd;
  end

  always_comb begin
    alloc_arith.cls          = alloc_instr.cls;
    alloc_arith.src1         = span_of(alloc_instr.src1);
    alloc_arith.src2         = span_of(alloc_instr.src2);
    alloc_arith.dst          = span_of(alloc_instr.dst);
    alloc_arith.v0_rd        = alloc_instr.v0_rd;
    alloc_arith.op           = alloc_instr.op;
    alloc_arith.sew          = alloc_instr.sew;
    alloc_arith.a_w          = alloc_instr.a_w;
    alloc_arith.d_w          = alloc_instr.d_w;
    alloc_arith.act_w        = alloc_instr.act_w;
    alloc_arith.b_scalar     = alloc_instr.b_scalar;
    alloc_arith.c_used       = alloc_instr.c_used;
    alloc_arith.mask_operand = alloc_instr.mask_operand;
    alloc_arith.vm           = alloc_instr.vm;
    alloc_arith.narrow       = alloc_instr.narrow;
    alloc_arith.mask_rmw     = alloc_instr.mask_rmw;
    alloc_arith.lg_uops      = alloc_instr.lg_uops;
    alloc_arith.sh1          = alloc_instr.sh1;
    alloc_arith.sh2          = alloc_instr.sh2;
    alloc_arith.shd          = alloc_instr.shd;
    alloc_arith.vxrm         = alloc_instr.vxrm;
    alloc_arith.merge        = alloc_instr.merge;
    alloc_arith.xop          = alloc_instr.xop;
    alloc_arith.xregs        = alloc_instr.xregs;
    alloc_arith.vlmax        = alloc_instr.vlmax;
    alloc_arith.vl           = alloc_instr.vl;
    alloc_arith.vstart       = alloc_instr.vstart;
    alloc_arith.scalar       = alloc_instr.scalar;
    if (alloc_instr.dst_copy) begin
      alloc_arith.from_w = alloc_instr.src2.lay;
    end else if (alloc_instr.dst_whole) begin
      alloc_arith.from_w = alloc_instr.dst_old;
    end else begin
      alloc_arith.from_w = alloc_instr.sew;
    end
  end

  always_comb begin
    alloc_mem.store     = alloc_instr.store;
    alloc_mem.mode      = alloc_instr.mode;
    alloc_mem.ff        = alloc_instr.ff;
    alloc_mem.nf        = alloc_instr.nf;
    alloc_mem.eew       = alloc_instr.eew;
    alloc_mem.sew       = alloc_instr.sew;
    alloc_mem.data_regs = alloc_instr.data_regs;
    alloc_mem.idx_regs  = alloc_instr.idx_regs;
    alloc_mem.vd        = alloc_instr.store ? alloc_instr.srcd.base : alloc_instr.dst.base;
    alloc_mem.vs2       = alloc_instr.src2.base;
    alloc_mem.vm        = alloc_instr.vm;
    alloc_mem.v0_rd     = alloc_instr.v0_rd;
    alloc_mem.vl        = alloc_instr.vl;
    alloc_mem.vstart    = alloc_instr.vstart;
    alloc_mem.base      = alloc_instr.scalar;
    alloc_mem.stride    = alloc_instr.stride;
    alloc_mem.range_ok  = alloc_instr.range_ok;
  end

  // The fill levels are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  jv_vseq_opq #(
      .WIDTH($bits(varith_t)),
      .DEPTH(OP_DEPTH)
  ) u_arith_ops (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc && !alloc_is_mem),
      .push_ready_o(arith_room),
      .push_data_i (alloc_arith),
      .pop_valid_o (),
      .pop_ready_i (arith_pop),
      .pop_data_o  (arith_head),
      .count_o     ()
  );

  jv_vseq_opq #(
      .WIDTH($bits(vmemop_t)),
      .DEPTH(OP_DEPTH)
  ) u_mem_ops (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc && alloc_is_mem),
      .push_ready_o(mem_room),
      .push_data_i (alloc_mem),
      .pop_valid_o (),
      .pop_ready_i (mem_fire),
      .pop_data_o  (mem_head),
      .count_o     ()
  );

  jv_fifo #(
      .WIDTH(VID_W),
      .DEPTH(OP_DEPTH)
  ) u_arith_ids (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc && !alloc_is_mem),
      .push_ready_o(),
      .push_data_i (alloc_id),
      .pop_valid_o (arith_sel_valid),
      .pop_ready_i (arith_pop),
      .pop_data_o  (arith_sel),
      .count_o     ()
  );

  jv_fifo #(
      .WIDTH(VID_W),
      .DEPTH(OP_DEPTH)
  ) u_mem_ids (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc && alloc_is_mem),
      .push_ready_o(),
      .push_data_i (alloc_id),
      .pop_valid_o (mem_sel_valid),
      .pop_ready_i (mem_fire),
      .pop_data_o  (mem_sel),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign arith_pop = (arith_fire && arith_fire_last) || xl_fire;

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  ventry_t                  entry         [SB_ENTRIES];
  logic    [     CNT_W-1:0] entry_issued  [SB_ENTRIES];
  logic    [     CNT_W-1:0] entry_written [SB_ENTRIES];
  logic    [   N_VREGS-1:0] entry_rl      [SB_ENTRIES];
  logic    [SB_ENTRIES-1:0] entry_post;
  logic    [   N_VREGS-1:0] busy_w        [SB_ENTRIES];
  logic    [   N_VREGS-1:0] busy_r        [SB_ENTRIES];
  logic    [   N_VREGS-1:0] busy_all_w;
  logic    [   N_VREGS-1:0] busy_all_r;

  logic    [     VID_W-1:0] arith_fire_id;
  logic    [     VID_W-1:0] xl_id;
  logic                     xl_done;
  logic    [     VID_W-1:0] xl_done_id;
  logic    [     VID_W-1:0] mem_id;
  logic                     lw_gnt;
  logic    [     VID_W-1:0] lw_id;
  logic    [    VREG_W-1:0] lw_reg;
  logic                     xl_idle;

  jv_vseq_sb u_sb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (alloc),
      .alloc_id_i      (alloc_id),
      .alloc_entry_i   (alloc_entry),
      .alloc_check_i   (alloc_check),
      .alloc_relayout_i(alloc_relayout),
      .alloc_post_i    (alloc_post),
      .arith_fire_i    (arith_fire),
      .arith_id_i      (arith_fire_id),
      .arith_last_i    (arith_fire_last),
      .wb_valid_i      (arith.wb_valid),
      .wb_id_i         (arith.wb_id),
      .wb_last_i       (arith.wb_last),
      .xl_fire_i       (xl_fire),
      .xl_id_i         (xl_id),
      .xl_done_i       (xl_done),
      .xl_done_id_i    (xl_done_id),
      .rl_done_i       (rl_done),
      .rl_done_id_i    (rl_done_id),
      .rl_done_reg_i   (rl_done_reg),
      .mem_fire_i      (mem_fire),
      .mem_id_i        (mem_id),
      .mem_light_i     (mem_light),
      .lw_gnt_i        (lw_gnt),
      .lw_id_i         (lw_id),
      .lw_reg_i        (lw_reg),
      .wr_rel_i        (vmem.wr_rel),
      .mem_done_i      (vmem.done_valid),
      .mem_done_id_i   (vmem.done_id),
      .chk_i           (vmem.chk_valid),
      .entry_o         (entry),
      .entry_valid_o   (entry_valid),
      .entry_taken_o   (entry_taken),
      .entry_light_o   (entry_light),
      .entry_sent_o    (entry_sent),
      .entry_issued_o  (entry_issued),
      .entry_written_o (entry_written),
      .entry_rl_o      (entry_rl),
      .entry_post_o    (entry_post),
      .busy_w_o        (busy_w),
      .busy_r_o        (busy_r),
      .busy_all_w_o    (busy_all_w),
      .busy_all_r_o    (busy_all_r)
  );

  // ==========================================================================
  // Arithmetic issue
  // ==========================================================================
  logic [ENTRY_W-1:0] arith_entry;

  assign arith_entry = arith_sel[ENTRY_W-1:0];

  jv_vseq_arith u_arith (
      .sel_valid_i(arith_sel_valid),
      .sel_i      (arith_sel),
      .op_i       (arith_head),
      .issued_i   (entry_issued[arith_entry]),
      .written_i  (entry_written[arith_entry]),
      .relayout_i (entry_rl[arith_entry]),
      .busy_w_i   (busy_w[arith_entry]),
      .busy_r_i   (busy_r[arith_entry]),
      .uop_valid_o(arith.valid),
      .uop_o      (arith.uop),
      .uop_ready_i(arith.ready),
      .fire_o     (arith_fire),
      .fire_id_o  (arith_fire_id),
      .fire_last_o(arith_fire_last)
  );

  // ==========================================================================
  // Memory and cross-lane issue
  // ==========================================================================
  jv_vseq_mem u_mem (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .arith_op_i       (arith_head),
      .mem_op_i         (mem_head),
      .entry_valid_i    (entry_valid),
      .entry_sent_i     (entry_sent),
      .entry_post_i     (entry_post),
      .entry_light_i    (entry_light),
      .entry_rl_i       (entry_rl),
      .busy_w_i         (busy_w),
      .busy_r_i         (busy_r),
      .busy_all_w_i     (busy_all_w),
      .busy_all_r_i     (busy_all_r),
      .arith_sel_valid_i(arith_sel_valid),
      .arith_sel_i      (arith_sel),
      .mem_sel_valid_i  (mem_sel_valid),
      .mem_sel_i        (mem_sel),
      .rl_valid_i       (rl_valid),
      .rl_head_i        (rl_head),
      .rl_pop_o         (rl_pop),
      .vxl              (vxl),
      .vmem             (vmem),
      .xl_fire_o        (xl_fire),
      .xl_id_o          (xl_id),
      .xl_done_o        (xl_done),
      .xl_done_id_o     (xl_done_id),
      .rl_done_o        (rl_done),
      .rl_done_id_o     (rl_done_id),
      .rl_done_reg_o    (rl_done_reg),
      .mem_fire_o       (mem_fire),
      .mem_id_o         (mem_id),
      .mem_light_o      (mem_light),
      .lw_gnt_o         (lw_gnt),
      .lw_id_o          (lw_id),
      .lw_reg_o         (lw_reg),
      .xl_idle_o        (xl_idle)
  );

  // ==========================================================================
  // Core status
  // ==========================================================================
  // Memory instructions still in the queue count as unsent and as committed
  // remote work, so the core's order and drain rules see them
  logic ld_queued;
  logic st_queued;

  always_comb begin
    ld_queued = stage_load;
    st_queued = stage_store;
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      if (entry_valid[e] && !entry_sent[e]) begin
        ld_queued = ld_queued || (entry[ENTRY_W'(e)].cls == CL_LOAD);
        st_queued = st_queued || (entry[ENTRY_W'(e)].cls == CL_STORE);
      end
    end
  end

  // An empty access reports its check a cycle after allocation, which keeps
  // the decoder off the path to the core. The core holds younger instructions
  // until then, so it never meets a check result from the VLSU.
  logic noop_check_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) noop_check_q <= 1'b0;
    else noop_check_q <= noop_check;
  end

  // ==========================================================================
  // Unit status to the core and the NI
  // ==========================================================================
  // Every flag that the VLSU, the cross-lane unit or the lanes send on to the
  // core passes a register here, so that no path crosses two unit boundaries.
  logic                     chk_valid_q;
  logic                     chk_fault_q;
  logic                     chk_trim_q;
  logic      [  VL_W-1:0]   chk_vstart_q;
  logic      [      63:0]   chk_addr_q;
  logic      [       4:0]   chk_cause_q;
  logic                     xres_valid_q;
  logic      [      63:0]   xres_q;
  logic                     vxsat_q;
  logic                     bus_err_q;
  logic                     bus_err_store_q;
  logic                     bus_err_more_q;
  logic      [      63:0]   bus_err_addr_q;
  logic                     lsu_idle_q;
  logic                     ld_unsent_q;
  logic                     st_unsent_q;
  logic      [       1:0]   ld_sent_q;
  logic      [       1:0]   st_sent_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chk_valid_q     <= 1'b0;
      xres_valid_q    <= 1'b0;
      vxsat_q         <= 1'b0;
      bus_err_q       <= 1'b0;
      bus_err_store_q <= 1'b0;
      bus_err_more_q  <= 1'b0;
      lsu_idle_q      <= 1'b1;
      ld_unsent_q     <= 1'b0;
      st_unsent_q     <= 1'b0;
      ld_sent_q       <= '0;
      st_sent_q       <= '0;
    end else begin
      chk_valid_q     <= vmem.chk_valid;
      xres_valid_q    <= vxl.xres_valid;
      vxsat_q         <= arith.vxsat;
      bus_err_q       <= vmem.bus_err;
      bus_err_store_q <= vmem.bus_err_store;
      bus_err_more_q  <= vmem.bus_err_more;
      lsu_idle_q      <= vmem.idle;
      ld_unsent_q     <= vmem.ld_unsent;
      st_unsent_q     <= vmem.st_unsent;
      ld_sent_q       <= {ld_sent_q[0], mem_fire && !mem_head.store};
      st_sent_q       <= {st_sent_q[0], mem_fire && mem_head.store};
    end
  end

  always_ff @(posedge clk_i) begin
    chk_fault_q    <= vmem.chk_fault;
    chk_trim_q     <= vmem.chk_trim;
    chk_vstart_q   <= vmem.chk_vstart;
    chk_addr_q     <= vmem.chk_addr;
    chk_cause_q    <= vmem.chk_cause;
    xres_q         <= vxl.xres;
    bus_err_addr_q <= vmem.bus_err_addr;
  end

  assign disp.mem_done         = (chk_valid_q && !chk_fault_q && !chk_trim_q) || noop_check_q;
  assign disp.mem_fault        = chk_valid_q && chk_fault_q;
  assign disp.mem_fault_vstart = 64'(chk_vstart_q);
  assign disp.mem_fault_addr   = chk_addr_q;
  assign disp.mem_fault_cause  = chk_cause_q;
  assign disp.mem_trim         = chk_valid_q && !chk_fault_q && chk_trim_q;
  assign disp.mem_new_vl       = 64'(chk_vstart_q);
  assign disp.xres_valid       = xres_valid_q;
  assign disp.xres             = xres_q;
  assign disp.vxsat_set        = vxsat_q;
  assign disp.bus_err          = bus_err_q;
  assign disp.bus_err_store    = bus_err_store_q;
  assign disp.bus_err_more     = bus_err_more_q;
  assign disp.bus_err_addr     = bus_err_addr_q;

  // A command leaves the queue a cycle or two before the VLSU flags it
  // through the register above, so the two cycles after it count as unsent
  // and busy. A pending saturation or bus error also holds idle low, so the
  // core reads vxsat or takes the interrupt only after the write has landed.
  assign disp.idle = queue_empty && (entry_valid == '0) && xl_idle && lsu_idle_q &&
                     (ld_sent_q == '0) && (st_sent_q == '0) && !vxsat_q && !bus_err_q;
  assign disp.vload_unsent  = ld_unsent_q || ld_queued || (ld_sent_q != '0);
  assign disp.vstore_unsent = st_unsent_q || st_queued || (st_sent_q != '0);

  // The room flag goes to the core's dispatch handshake from a register, so
  // no path runs from the VLSU through this unit into the core. A memory
  // instruction taken in this cycle clears it, because it is not yet queued.
  logic mem_accept;
  logic below_limit_q;

  assign mem_accept = disp.valid && disp.ready &&
                      (disp.instr[6:0] == 7'b0000111 || disp.instr[6:0] == 7'b0100111);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) below_limit_q <= 1'b0;
    else below_limit_q <= vmem.below_limit && !ld_queued && !st_queued && !mem_accept;
  end

  assign disp.remote_below_limit = below_limit_q;

  // The load-store unit takes no pc, so the dispatched one is dropped here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_pc;
  assign unused_pc = ^disp.pc;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
