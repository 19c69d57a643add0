// ============================================================================
// jv_core.sv : Six-stage RV64IMA scalar core with vector dispatch
// ============================================================================

module jv_core
  import jv_pkg::*;
  import jv_core_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [63:0]        hart_id_i,
    jv_mem_if.requester        imem,
    jv_mem_if.requester        dmem,
    jv_tcm_if.requester        tcm,
    jv_tcfg_if.core            tcfg,
    jv_vdisp_if.core           vdisp,
    input  logic               irq_ext_i
);

  localparam int unsigned N_PMP = 8;

  // ==========================================================================
  // Shared state
  // ==========================================================================
  logic [1:0]             priv;
  logic                   priv_data_m;
  logic                   mstatus_tw;
  // Read by the bound retirement trace
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0]            mstatus;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [N_PMP-1:0][7:0]  pmp_cfg;
  logic [N_PMP-1:0][53:0] pmp_addr;

  // Vector CSRs
  logic [63:0]            vstart;
  logic [1:0]             vxrm;
  logic [63:0]            vl;
  logic [63:0]            vtype;
  logic                   vs_off;

  // Redirects, oldest first
  logic        w_redirect;
  logic [63:0] w_redirect_pc;
  logic        w_flush;
  logic        x_redirect;
  logic [63:0] x_redirect_pc;
  logic        d_redirect;
  logic [63:0] d_redirect_pc;
  logic        fetch_redirect;
  logic [63:0] fetch_redirect_pc;
  logic        fence_i_flush;

  // Stage handshakes
  logic        w_retire;
  logic        w_free;
  logic        m_advance;
  logic        m_free;
  logic        x_advance;
  logic        x_free;
  logic        d_advance;
  logic        d_free;
  logic        d_load;

  // Registered control inputs
  part_cfg_t   cfg_q;
  logic        stop_q;
  logic        irq_ext_q;

  // Run control
  logic        halted_q;
  logic        sleeping_q;
  logic        start_redirect;

  // ==========================================================================
  // Control inputs
  // ==========================================================================
  // Configuration, stop and the external interrupt are sampled once, so no
  // input port reaches the stage handshakes in the same cycle. Only the
  // window fields of the configuration are kept.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q     <= '0;
      stop_q    <= 1'b1;
      irq_ext_q <= 1'b0;
    end else begin
      cfg_q           <= '0;
      cfg_q.valid     <= tcfg.cfg.valid;
      cfg_q.bank_log2 <= tcfg.cfg.bank_log2;
      cfg_q.dram_en   <= tcfg.cfg.dram_en;
      cfg_q.dram_log2 <= tcfg.cfg.dram_log2;
      stop_q          <= tcfg.stop;
      irq_ext_q       <= irq_ext_i;
    end
  end

  // ==========================================================================
  // F1 and F2
  // ==========================================================================
  logic        f2_valid;
  logic        f2_busy;
  logic [63:0] f2_pc;
  logic [31:0] f2_instr;
  logic        f2_fault;
  // D uses the direction bit of the counter only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]  f2_counter;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        refill_busy;
  logic [63:0] f1_pc;
  logic        bht_update;
  logic [63:0] x_pc_q;
  logic        x_taken;

  jv_core_fetch #(
      .N_PMP(N_PMP)
  ) u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_q),
      .pmp_cfg_i    (pmp_cfg),
      .pmp_addr_i   (pmp_addr),
      .priv_m_i     (priv == PRIV_M),
      .redirect_i   (fetch_redirect),
      .redirect_pc_i(fetch_redirect_pc),
      .hold_i       (halted_q || sleeping_q),
      .d_ready_i    (d_free),
      .flush_all_i  (fence_i_flush),
      .f2_valid_o   (f2_valid),
      .f2_busy_o    (f2_busy),
      .f2_pc_o      (f2_pc),
      .f2_instr_o   (f2_instr),
      .f2_fault_o   (f2_fault),
      .f2_counter_o (f2_counter),
      .refill_busy_o(refill_busy),
      .f1_pc_o      (f1_pc),
      .bht_update_i (bht_update),
      .bht_pc_i     (x_pc_q),
      .bht_taken_i  (x_taken),
      .inval_req_i  (tcfg.inval_req),
      .inval_ack_o  (tcfg.inval_ack),
      .imem         (imem)
  );

  // ==========================================================================
  // D stage
  // ==========================================================================
  logic        d_valid_q;
  logic [63:0] d_pc_q;
  logic [31:0] d_instr_q;
  logic        d_fault_q;
  logic        d_counter_q;

  ctrl_t       d_ctrl;
  logic [63:0] d_imm;
  exc_t        d_exc;
  logic [63:0] d_rs1;
  logic [63:0] d_rs2;
  logic        d_hazard;
  logic        d_pred_taken;
  logic [63:0] d_target;
  logic [63:0] d_pc4;

  assign d_load = f2_valid && d_free && !fetch_redirect;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d_valid_q   <= 1'b0;
      d_pc_q      <= '0;
      d_instr_q   <= '0;
      d_fault_q   <= 1'b0;
      d_counter_q <= 1'b0;
    end else begin
      if (w_flush || x_redirect || d_redirect) begin
        d_valid_q <= 1'b0;
      end else if (d_load) begin
        d_valid_q <= 1'b1;
      end else if (d_advance) begin
        d_valid_q <= 1'b0;
      end
      if (d_load) begin
        d_pc_q      <= f2_pc;
        d_instr_q   <= f2_instr;
        d_fault_q   <= f2_fault;
        d_counter_q <= f2_counter[1];
      end
    end
  end

  // An older vector instruction in flight clears vstart before this one
  // dispatches, so only the arithmetic vstart rule needs this view of it.
  logic d_vstart_zero;
  logic vector_in_flight;


  jv_core_decode u_decode (
      .instr_i      (d_instr_q),
      .priv_i       (priv),
      .tw_i         (mstatus_tw),
      .vtype_i      (vtype),
      .vl_i         (vl[8:0]),
      .vstart_zero_i(d_vstart_zero),
      .vs_off_i     (vs_off),
      .ctrl_o       (d_ctrl),
      .imm_o        (d_imm)
  );

  always_comb begin
    d_exc      = '0;
    d_exc.tval = d_pc_q;
    if (d_fault_q) begin
      d_exc.valid = 1'b1;
      d_exc.cause = EXC_IACCESS;
    end else if (d_ctrl.illegal) begin
      d_exc.valid = 1'b1;
      d_exc.cause = EXC_ILLEGAL;
      d_exc.tval  = {32'd0, d_instr_q};
    end else if (d_ctrl.ecall) begin
      d_exc.valid = 1'b1;
      d_exc.cause = (priv == PRIV_M) ? EXC_ECALL_M : EXC_ECALL_U;
      d_exc.tval  = '0;
    end else if (d_ctrl.ebreak) begin
      d_exc.valid = 1'b1;
      d_exc.cause = EXC_BREAKPOINT;
    end
  end

  // Static prediction for jal and backward branches, counters otherwise
  assign d_target     = d_pc_q + d_imm;
  assign d_pc4        = d_pc_q + 64'd4;
  assign d_pred_taken = !d_exc.valid &&
                        (d_ctrl.jal || (d_ctrl.branch && (d_imm[63] || d_counter_q)));

  // ==========================================================================
  // Register file
  // ==========================================================================
  logic        rf_we;
  logic [4:0]  rf_waddr;
  logic [63:0] rf_wdata;

  jv_core_regfile u_regfile (
      .clk_i     (clk_i),
      .rs1_addr_i(d_ctrl.rs1),
      .rs2_addr_i(d_ctrl.rs2),
      .rs1_data_o(d_rs1),
      .rs2_data_o(d_rs2),
      .we_i      (rf_we),
      .rd_addr_i (rf_waddr),
      .rd_data_i (rf_wdata)
  );

  // ==========================================================================
  // X stage registers
  // ==========================================================================
  logic        x_valid_q;
  logic [31:0] x_instr_q;
  ctrl_t       x_ctrl_q;
  logic [63:0] x_imm_q;
  logic [63:0] x_rs1_q;
  logic [63:0] x_rs2_q;
  logic        x_pred_taken_q;
  logic [63:0] x_target_q;
  exc_t        x_exc_q;

  logic        x_late;
  logic        m_late;
  logic        m_valid_q;
  ctrl_t       m_ctrl_q;
  logic        w_valid_q;
  ctrl_t       w_ctrl_q;
  logic [63:0] m_result_q;
  logic [63:0] w_result_q;

  // Results that appear only in W: loads, AMOs, multiplies, CSR reads
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic late_result(ctrl_t ctrl);
    return (ctrl.mem != MEM_NONE) || ctrl.mul || ctrl.csr || ctrl.vxres;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign x_late = late_result(x_ctrl_q);
  assign m_late = late_result(m_ctrl_q);

  assign vector_in_flight = (x_valid_q && (x_ctrl_q.vec || x_ctrl_q.vset)) ||
                            (m_valid_q && (m_ctrl_q.vec || m_ctrl_q.vset)) ||
                            (w_valid_q && (w_ctrl_q.vec || w_ctrl_q.vset));
  assign d_vstart_zero    = (vstart == '0) || vector_in_flight;

  // Load-use and multiplier interlock
  always_comb begin
    d_hazard = 1'b0;
    if (x_valid_q && x_late && x_ctrl_q.rd_we) begin
      if ((d_ctrl.rs1_used && d_ctrl.rs1 == x_ctrl_q.rd) ||
          (d_ctrl.rs2_used && d_ctrl.rs2 == x_ctrl_q.rd)) begin
        d_hazard = 1'b1;
      end
    end
    if (m_valid_q && m_late && m_ctrl_q.rd_we) begin
      if ((d_ctrl.rs1_used && d_ctrl.rs1 == m_ctrl_q.rd) ||
          (d_ctrl.rs2_used && d_ctrl.rs2 == m_ctrl_q.rd)) begin
        d_hazard = 1'b1;
      end
    end
    // A late result still waiting in W reaches D through the register file
    if (w_valid_q && late_result(w_ctrl_q) && w_ctrl_q.rd_we && !w_retire) begin
      if ((d_ctrl.rs1_used && d_ctrl.rs1 == w_ctrl_q.rd) ||
          (d_ctrl.rs2_used && d_ctrl.rs2 == w_ctrl_q.rd)) begin
        d_hazard = 1'b1;
      end
    end
    // Vector decode reads vtype and vl, which only a vset in flight changes
    if ((d_ctrl.vec || d_ctrl.vset) &&
        ((x_valid_q && x_ctrl_q.vset) || (m_valid_q && m_ctrl_q.vset) ||
         (w_valid_q && w_ctrl_q.vset))) begin
      d_hazard = 1'b1;
    end
  end

  assign d_advance = d_valid_q && x_free && !d_hazard;
  assign d_free    = !d_valid_q || d_advance;

  assign d_redirect    = d_advance && d_pred_taken && !x_redirect && !w_flush;
  assign d_redirect_pc = d_target;

  // X operands with bypass from M and W
  logic [63:0] x_op1;
  logic [63:0] x_op2;

  always_comb begin
    x_op1 = x_rs1_q;
    x_op2 = x_rs2_q;
    if (w_valid_q && w_ctrl_q.rd_we && !late_result(w_ctrl_q)) begin
      if (x_ctrl_q.rs1_used && x_ctrl_q.rs1 == w_ctrl_q.rd) x_op1 = w_result_q;
      if (x_ctrl_q.rs2_used && x_ctrl_q.rs2 == w_ctrl_q.rd) x_op2 = w_result_q;
    end
    if (m_valid_q && m_ctrl_q.rd_we && !m_late) begin
      if (x_ctrl_q.rs1_used && x_ctrl_q.rs1 == m_ctrl_q.rd) x_op1 = m_result_q;
      if (x_ctrl_q.rs2_used && x_ctrl_q.rs2 == m_ctrl_q.rd) x_op2 = m_result_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      x_valid_q      <= 1'b0;
      x_pc_q         <= '0;
      x_instr_q      <= '0;
      x_ctrl_q       <= '0;
      x_imm_q        <= '0;
      x_rs1_q        <= '0;
      x_rs2_q        <= '0;
      x_pred_taken_q <= 1'b0;
      x_target_q     <= '0;
      x_exc_q        <= '0;
    end else begin
      if (w_flush || x_redirect) begin
        x_valid_q <= 1'b0;
      end else if (d_advance) begin
        x_valid_q <= 1'b1;
      end else if (x_advance) begin
        x_valid_q <= 1'b0;
      end
      if (d_advance) begin
        x_pc_q         <= d_pc_q;
        x_instr_q      <= d_instr_q;
        x_ctrl_q       <= d_ctrl;
        x_imm_q        <= d_imm;
        x_rs1_q        <= d_rs1;
        x_rs2_q        <= d_rs2;
        x_pred_taken_q <= d_pred_taken;
        x_target_q     <= d_pred_taken ? d_pc4 : d_target;
        x_exc_q        <= d_exc;
      end else if (x_valid_q) begin
        // Operands held in X keep following their producers
        x_rs1_q <= x_op1;
        x_rs2_q <= x_op2;
      end
    end
  end

  // ==========================================================================
  // X stage: ALU, AGU, branch resolve, divider
  // ==========================================================================
  logic [63:0] alu_a;
  logic [63:0] alu_b;
  logic [63:0] alu_result;
  logic [63:0] agu_sum;
  logic [63:0] x_pc4;
  logic        branch_cond;
  logic [63:0] x_actual_target;
  logic [63:0] x_result;
  exc_t        x_exc;
  logic        div_busy;
  logic        div_done;
  logic [63:0] div_result;
  logic        div_wait;

  always_comb begin
    unique case (x_ctrl_q.opa_sel)
      OPA_PC:   alu_a = x_pc_q;
      OPA_ZERO: alu_a = '0;
      default:  alu_a = x_op1;
    endcase
  end

  assign alu_b = x_ctrl_q.opb_imm ? x_imm_q : x_op2;

  jv_core_alu u_alu (
      .op_i    (x_ctrl_q.alu_op),
      .word_i  (x_ctrl_q.word),
      .a_i     (alu_a),
      .b_i     (alu_b),
      .result_o(alu_result)
  );

  assign agu_sum = x_op1 + x_imm_q;
  assign x_pc4   = x_pc_q + 64'd4;

  always_comb begin
    unique case (x_instr_q[14:12])
      3'b000:  branch_cond = (x_op1 == x_op2);
      3'b001:  branch_cond = (x_op1 != x_op2);
      3'b100:  branch_cond = ($signed(x_op1) < $signed(x_op2));
      3'b101:  branch_cond = ($signed(x_op1) >= $signed(x_op2));
      3'b110:  branch_cond = (x_op1 < x_op2);
      default: branch_cond = (x_op1 >= x_op2);
    endcase
  end

  assign x_taken = x_ctrl_q.jal || x_ctrl_q.jalr || (x_ctrl_q.branch && branch_cond);

  // x_target_q holds the path D did not take
  always_comb begin
    if (x_ctrl_q.jalr) begin
      x_actual_target = {agu_sum[63:1], 1'b0};
    end else if (x_pred_taken_q) begin
      x_actual_target = x_pc_q + x_imm_q;
    end else begin
      x_actual_target = x_target_q;
    end
  end

  always_comb begin
    x_exc = x_exc_q;
    if (!x_exc_q.valid && x_taken && x_actual_target[1]) begin
      x_exc.valid = 1'b1;
      x_exc.cause = EXC_IADDR_MISALIGN;
      x_exc.tval  = x_actual_target;
    end
  end

  assign x_redirect = x_advance && !x_exc.valid && !w_flush &&
                      (x_ctrl_q.jalr || (x_ctrl_q.branch && (branch_cond != x_pred_taken_q)));
  assign x_redirect_pc = x_taken ? x_actual_target : x_pc4;
  assign bht_update    = x_advance && x_ctrl_q.branch && !x_exc_q.valid;

  jv_core_div u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (x_valid_q && x_ctrl_q.div && !x_exc_q.valid && !div_busy),
      .kill_i  (w_flush),
      .ack_i   (x_advance),
      .op_i    (x_ctrl_q.div_op),
      .word_i  (x_ctrl_q.word),
      .a_i     (x_op1),
      .b_i     (x_op2),
      .busy_o  (div_busy),
      .done_o  (div_done),
      .result_o(div_result)
  );

  assign div_wait = x_ctrl_q.div && !x_exc_q.valid && !div_done;

  // vset results: new vl in the result, new vtype in the store operand
  logic [63:0] vset_vl;
  logic [63:0] vset_vtype;
  logic        vset_vtype_write;
  logic [63:0] x_store;

  jv_core_vset u_vset (
      .instr_i      (x_instr_q),
      .rs1_i        (x_op1),
      .rs2_i        (x_op2),
      .vtype_i      (vtype),
      .vl_i         (vl),
      .vl_o         (vset_vl),
      .vtype_o      (vset_vtype),
      .vtype_write_o(vset_vtype_write)
  );

  assign x_store = x_ctrl_q.vset ? vset_vtype : x_op2;

  always_comb begin
    if (x_ctrl_q.jal || x_ctrl_q.jalr) begin
      x_result = x_pc4;
    end else if (x_ctrl_q.div) begin
      x_result = div_result;
    end else if (x_ctrl_q.mul || x_ctrl_q.vec) begin
      x_result = x_op1;
    end else if (x_ctrl_q.vset) begin
      x_result = vset_vl;
    end else if (x_ctrl_q.csr) begin
      x_result = x_instr_q[14] ? x_imm_q : x_op1;
    end else begin
      x_result = alu_result;
    end
  end

  assign x_advance = x_valid_q && m_free && !div_wait;
  assign x_free    = !x_valid_q || x_advance;

  // ==========================================================================
  // M stage
  // ==========================================================================
  logic [63:0] m_pc_q;
  logic [31:0] m_instr_q;
  logic [63:0] m_addr_q;
  logic [63:0] m_store_q;
  logic        m_vtype_write_q;
  exc_t        m_exc_q;
  region_e     m_region;
  exc_t        m_lsu_exc;
  exc_t        m_exc;
  logic        m_stall;
  logic        m_range_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m_valid_q  <= 1'b0;
      m_pc_q     <= '0;
      m_instr_q  <= '0;
      m_ctrl_q   <= '0;
      m_result_q <= '0;
      m_addr_q   <= '0;
      m_store_q  <= '0;
      m_vtype_write_q <= 1'b0;
      m_exc_q    <= '0;
    end else begin
      if (w_flush) begin
        m_valid_q <= 1'b0;
      end else if (x_advance) begin
        m_valid_q <= 1'b1;
      end else if (m_advance) begin
        m_valid_q <= 1'b0;
      end
      if (x_advance) begin
        m_pc_q     <= x_pc_q;
        m_instr_q  <= x_instr_q;
        m_ctrl_q   <= x_ctrl_q;
        m_result_q <= x_result;
        m_addr_q   <= agu_sum;
        m_store_q  <= x_store;
        m_vtype_write_q <= vset_vtype_write;
        m_exc_q    <= x_exc;
      end
    end
  end

  assign m_exc     = m_exc_q.valid ? m_exc_q : m_lsu_exc;
  assign m_advance = m_valid_q && w_free && !m_stall;
  assign m_free    = !m_valid_q || m_advance;

  // Unit-stride vector range: X placed the base in the result and the last
  // byte in the address
  jv_core_vrange #(
      .N_PMP(N_PMP)
  ) u_vrange (
      .cfg_i     (cfg_q),
      .pmp_cfg_i (pmp_cfg),
      .pmp_addr_i(pmp_addr),
      .priv_m_i  (priv_data_m),
      .lo_i      (m_result_q),
      .hi_i      (m_addr_q),
      .store_i   (m_ctrl_q.vstore),
      .eew_i     (m_ctrl_q.veew),
      .ok_o      (m_range_ok)
  );

  // ==========================================================================
  // W stage registers
  // ==========================================================================
  logic [63:0] w_pc_q;
  logic [31:0] w_instr_q;
  logic [63:0] w_addr_q;
  logic [63:0] w_store_q;
  region_e     w_region_q;
  exc_t        w_exc_q;
  // Read by the bound retirement trace
  /* verilator lint_off UNUSEDSIGNAL */
  logic        w_vtype_write_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        w_range_ok_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q  <= 1'b0;
      w_pc_q     <= '0;
      w_instr_q  <= '0;
      w_ctrl_q   <= '0;
      w_result_q <= '0;
      w_addr_q   <= '0;
      w_store_q  <= '0;
      w_region_q <= RGN_NONE;
      w_exc_q    <= '0;
      w_vtype_write_q <= 1'b0;
      w_range_ok_q    <= 1'b0;
    end else begin
      if (w_flush) begin
        w_valid_q <= 1'b0;
      end else if (m_advance) begin
        w_valid_q <= 1'b1;
      end else if (w_free) begin
        w_valid_q <= 1'b0;
      end
      // Fields hold across bubbles, so the trace reads a CSR after its write
      if (m_advance && !w_flush) begin
        w_pc_q     <= m_pc_q;
        w_instr_q  <= m_instr_q;
        w_ctrl_q   <= m_ctrl_q;
        w_result_q <= m_result_q;
        w_addr_q   <= m_addr_q;
        w_store_q  <= m_store_q;
        w_region_q <= m_region;
        w_exc_q    <= m_exc;
        w_vtype_write_q <= m_vtype_write_q;
        w_range_ok_q    <= m_range_ok;
      end
    end
  end

  // ==========================================================================
  // Multiplier, M and W stages
  // ==========================================================================
  logic [63:0] mul_result;

  jv_core_mul u_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (m_advance),
      .op_i    (m_ctrl_q.mul_op),
      .word_i  (m_ctrl_q.word),
      .a_i     (m_result_q),
      .b_i     (m_store_q),
      .result_o(mul_result)
  );

  // ==========================================================================
  // Load-store unit
  // ==========================================================================
  logic        w_go;
  logic        lsu_done;
  logic        lsu_started;
  logic        lsu_error;
  logic        lsu_retry;
  logic [63:0] lsu_rdata;
  logic        posted_empty;
  logic        lsu_idle;
  logic        buserr;
  logic [63:0] buserr_addr;
  logic        mtip;
  logic        msip;
  logic [63:0] mtime;
  logic        clear_reservation;
  logic        m_order_hold;
  logic        w_order_hold;

  jv_core_lsu #(
      .N_PMP(N_PMP)
  ) u_lsu (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_q),
      .pmp_cfg_i          (pmp_cfg),
      .pmp_addr_i         (pmp_addr),
      .priv_data_m_i      (priv_data_m),
      .flush_i            (w_flush),
      .m_valid_i          (m_valid_q && !m_exc_q.valid),
      .m_kind_i           (m_ctrl_q.mem),
      .m_size_i           (m_ctrl_q.mem_size),
      .m_addr_i           (m_addr_q),
      .m_advance_i        (m_advance),
      .m_hold_i           (m_order_hold),
      .m_region_o         (m_region),
      .m_exc_o            (m_lsu_exc),
      .m_stall_o          (m_stall),
      .w_go_i             (w_go && !w_order_hold),
      .w_kind_i           (w_ctrl_q.mem),
      .w_region_i         (w_region_q),
      .w_size_i           (w_ctrl_q.mem_size),
      .w_unsigned_i       (w_ctrl_q.mem_unsigned),
      .w_amo_op_i         (w_ctrl_q.amo_op),
      .w_addr_i           (w_addr_q),
      .w_store_data_i     (w_store_q),
      .w_advance_i        (w_free),
      .w_done_o           (lsu_done),
      .w_started_o        (lsu_started),
      .w_error_o          (lsu_error),
      .w_retry_o          (lsu_retry),
      .w_rdata_o          (lsu_rdata),
      .clear_reservation_i(clear_reservation),
      .posted_empty_o     (posted_empty),
      .idle_o             (lsu_idle),
      .buserr_o           (buserr),
      .buserr_addr_o      (buserr_addr),
      .mtip_o             (mtip),
      .msip_o             (msip),
      .mtime_o            (mtime),
      .tcm                (tcm),
      .dmem               (dmem)
  );

  // ==========================================================================
  // W stage: commit, traps and run control
  // ==========================================================================
  logic [63:0] csr_rdata;
  logic        csr_illegal;
  logic        csr_write;
  logic        irq_take;
  logic [5:0]  irq_cause;
  logic        wake;
  logic [63:0] trap_vector;
  logic [63:0] mepc;
  logic        w_stop;
  logic        w_irq;
  logic        w_exception;
  logic        w_trap;
  logic [5:0]  w_trap_cause;
  logic [63:0] w_trap_tval;
  logic        w_mem;
  logic        w_exec_done;
  logic        w_abandon;
  logic        w_halt;
  logic        empty_halt;
  logic [63:0] w_wb_data;
  logic        pipe_empty;
  logic        w_started;
  logic        w_irq_wait;
  logic        w_csr_vxsat;

  // Vector dispatch and completion
  logic        w_vsent_q;
  logic        w_vshown_q;
  logic        w_vrange_ok;
  logic        w_vwait;
  logic        w_vwaiting;
  logic        w_vdone;
  logic        w_vfault;
  logic        w_vtrim;
  logic        vdisp_fire;
  logic        vdisp_fire_q;
  logic        vload_sent_q;
  logic        vstore_sent_q;
  logic        vload_unsent_q;
  logic        vstore_unsent_q;
  logic        vec_idle;
  logic        vload_unsent;
  logic        vstore_unsent;

  logic        remote_room_q;
  logic        remote_room;
  logic        vec_idle_q;

  // Vector check results, one cycle behind the port
  logic        vchk_done_q;
  logic        vchk_fault_q;
  logic        vchk_trim_q;
  logic [7:0]  vchk_vstart_q;
  logic [8:0]  vchk_new_vl_q;
  logic [63:0] vchk_addr_q;
  logic [4:0]  vchk_cause_q;

  assign csr_write   = (w_instr_q[13:12] == 2'b01) || (w_instr_q[19:15] != 5'd0);
  assign w_csr_vxsat = (w_instr_q[31:20] == 12'h009) || (w_instr_q[31:20] == 12'h00F);

  // The vector unit may raise its status flags a cycle after it accepts an
  // instruction, so the dispatch cycle itself counts as busy and unsent.
  assign vec_idle = vdisp.idle && !vdisp_fire_q;

  // Interrupts wait for dispatched vector work to finish. A dispatch shown
  // to the vector unit is not withdrawn, so it counts as started.
  assign w_started   = lsu_started || w_vsent_q || w_vshown_q;
  assign w_stop      = w_valid_q && !w_started && stop_q && !halted_q;
  assign w_irq_wait  = w_valid_q && !w_started && irq_take && !w_stop && !vec_idle;
  assign w_irq       = w_valid_q && !w_started && irq_take && !w_stop && vec_idle;
  assign w_exception = w_valid_q && !w_stop && !w_irq && !w_irq_wait &&
                       (w_exc_q.valid || (w_ctrl_q.csr && csr_illegal));
  assign w_go        = w_valid_q && !w_stop && !w_irq && !w_irq_wait && !w_exception;
  assign w_mem       = (w_ctrl_q.mem != MEM_NONE);

  // Scalar order behind vector memory instructions. The unsent flags are
  // sampled before they hold the LSU, to keep the vector unit off the stall
  // path into fetch and off the TCM request. The sent bits cover the cycle
  // after a dispatch until the sampled flag arrives, and a falling flag holds
  // a scalar access one cycle longer.
  assign vload_unsent  = vload_unsent_q || vload_sent_q;
  assign vstore_unsent = vstore_unsent_q || vstore_sent_q;
  assign m_order_hold  = vstore_unsent || (w_valid_q && w_ctrl_q.vstore);
  assign w_order_hold  = w_mem && (w_region_q != RGN_TREG) &&
                         ((w_region_q == RGN_TCM &&
                           (w_ctrl_q.mem == MEM_LOAD || w_ctrl_q.mem == MEM_LR)) ? 1'b0 :
                          (vload_unsent || vstore_unsent));

  // The check results are sampled before W acts on them. A result that
  // retires or traps in W moves the stage handshakes and the fetch address,
  // and a port there would join the vector unit's timing to the instruction
  // cache's.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vchk_done_q  <= 1'b0;
      vchk_fault_q <= 1'b0;
      vchk_trim_q  <= 1'b0;
    end else begin
      vchk_done_q  <= vdisp.mem_done;
      vchk_fault_q <= vdisp.mem_fault;
      vchk_trim_q  <= vdisp.mem_trim;
    end
  end

  always_ff @(posedge clk_i) begin
    vchk_vstart_q <= vdisp.mem_fault_vstart[7:0];
    vchk_new_vl_q <= vdisp.mem_new_vl[8:0];
    vchk_addr_q   <= vdisp.mem_fault_addr;
    vchk_cause_q  <= vdisp.mem_fault_cause;
  end

  // The remote room flag is sampled here as well, because it already leaves
  // a register of the sequencer that the dispatch handshake returns to. The
  // sample is a cycle old, so a memory dispatch also waits out the cycle
  // after the previous one, which the sequencer has not yet counted.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) remote_room_q <= 1'b0;
    else remote_room_q <= vdisp.remote_below_limit;
  end

  assign remote_room = remote_room_q && !vload_sent_q && !vstore_sent_q;

  // Only unit-stride forms carry a range result, the rest wait for the VLSU
  assign w_vrange_ok = w_range_ok_q && w_ctrl_q.vrange;
  assign w_vwait     = w_ctrl_q.vxres || (w_ctrl_q.vmem && !w_vrange_ok);
  assign vdisp.valid = w_go && w_ctrl_q.vec && !w_vsent_q &&
                       (!w_ctrl_q.vmem || remote_room || w_vshown_q);
  assign vdisp_fire  = vdisp.valid && vdisp.ready;
  assign w_vwaiting  = w_vsent_q || (vdisp_fire && w_vwait);
  assign w_vfault    = w_go && w_vwaiting && w_ctrl_q.vmem && vchk_fault_q;
  assign w_vtrim     = w_go && w_vwaiting && w_ctrl_q.vmem && vchk_trim_q;

  // Retirement at dispatch, or on the completion the instruction waits for
  always_comb begin
    if (!w_vwaiting) begin
      w_vdone = vdisp_fire;
    end else if (w_ctrl_q.vxres) begin
      w_vdone = vdisp.xres_valid;
    end else begin
      w_vdone = vchk_done_q || vchk_trim_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_vsent_q       <= 1'b0;
      w_vshown_q      <= 1'b0;
      vdisp_fire_q    <= 1'b0;
      vload_sent_q    <= 1'b0;
      vstore_sent_q   <= 1'b0;
      vload_unsent_q  <= 1'b0;
      vstore_unsent_q <= 1'b0;
    end else begin
      if (w_free || w_vfault) begin
        w_vsent_q <= 1'b0;
      end else if (vdisp_fire && w_vwait) begin
        w_vsent_q <= 1'b1;
      end
      if (w_free || vdisp_fire) begin
        w_vshown_q <= 1'b0;
      end else if (vdisp.valid) begin
        w_vshown_q <= 1'b1;
      end
      vdisp_fire_q    <= vdisp_fire;
      vload_sent_q    <= vdisp_fire && w_ctrl_q.vmem && !w_ctrl_q.vstore;
      vstore_sent_q   <= vdisp_fire && w_ctrl_q.vstore;
      vload_unsent_q  <= vdisp.vload_unsent;
      vstore_unsent_q <= vdisp.vstore_unsent;
    end
  end

  always_comb begin
    if (w_ctrl_q.vec) begin
      w_exec_done = w_vdone;
    end else if (w_mem) begin
      w_exec_done = lsu_done;
    end else if (w_ctrl_q.fence || w_ctrl_q.fence_i) begin
      w_exec_done = posted_empty && vec_idle;
    end else if (w_ctrl_q.csr && w_csr_vxsat) begin
      w_exec_done = vec_idle;
    end else begin
      w_exec_done = 1'b1;
    end
  end

  assign w_retire  = w_go && w_exec_done;

  // Redirects follow only instructions that are not scalar memory accesses,
  // so a TCM or NI response does not reach the fetch stage through them
  logic w_retire_ctrl;
  logic w_exec_done_ctrl;

  always_comb begin
    if (w_ctrl_q.vec) begin
      w_exec_done_ctrl = w_vdone;
    end else if (w_mem) begin
      w_exec_done_ctrl = 1'b0;
    end else if (w_ctrl_q.fence || w_ctrl_q.fence_i) begin
      w_exec_done_ctrl = posted_empty && vec_idle;
    end else if (w_ctrl_q.csr && w_csr_vxsat) begin
      w_exec_done_ctrl = vec_idle;
    end else begin
      w_exec_done_ctrl = 1'b1;
    end
  end

  assign w_retire_ctrl = w_go && w_exec_done_ctrl;
  assign w_abandon = w_go && lsu_retry;
  assign w_trap    = w_irq || w_exception || (w_go && lsu_error) || w_vfault;
  assign w_halt    = w_stop || (w_abandon && stop_q);
  assign w_free    = !w_valid_q || w_retire || w_trap || w_halt || w_abandon;

  always_comb begin
    w_trap_cause = w_exc_q.cause;
    w_trap_tval  = w_exc_q.tval;
    if (w_irq) begin
      w_trap_cause = irq_cause;
      w_trap_tval  = '0;
    end else if (w_exception && !w_exc_q.valid) begin
      w_trap_cause = EXC_ILLEGAL;
      w_trap_tval  = {32'd0, w_instr_q};
    end else if (w_vfault) begin
      w_trap_cause = {1'b0, vchk_cause_q};
      w_trap_tval  = vchk_addr_q;
    end else if (!w_exception) begin
      w_trap_cause = ((w_ctrl_q.mem == MEM_LOAD) || (w_ctrl_q.mem == MEM_LR)) ?
                     EXC_LACCESS : EXC_SACCESS;
      w_trap_tval  = w_addr_q;
    end
  end

  // Every CSR access, fence.i, mret and wfi refetch after themselves
  assign pipe_empty = !w_valid_q && !m_valid_q && !x_valid_q && !d_valid_q && !f2_busy &&
                      !refill_busy;
  assign empty_halt = stop_q && !halted_q && pipe_empty;

  always_comb begin
    w_flush       = 1'b0;
    w_redirect    = 1'b0;
    w_redirect_pc = w_pc_q + 64'd4;
    if (w_trap) begin
      w_flush       = 1'b1;
      w_redirect    = 1'b1;
      w_redirect_pc = trap_vector;
    end else if (w_halt || w_abandon) begin
      w_flush       = 1'b1;
      w_redirect    = 1'b1;
      w_redirect_pc = w_pc_q;
    end else if (w_retire_ctrl && w_ctrl_q.mret) begin
      w_flush       = 1'b1;
      w_redirect    = 1'b1;
      w_redirect_pc = mepc;
    end else if (w_retire_ctrl && (w_ctrl_q.csr || w_ctrl_q.fence_i || w_ctrl_q.wfi || w_vtrim)) begin
      w_flush    = 1'b1;
      w_redirect = 1'b1;
    end
  end

  assign fence_i_flush     = w_retire_ctrl && w_ctrl_q.fence_i;
  assign clear_reservation = w_trap || (w_retire_ctrl && w_ctrl_q.mret);

  // Fetch redirect, oldest source first
  always_comb begin
    fetch_redirect    = 1'b1;
    fetch_redirect_pc = w_redirect_pc;
    if (w_redirect) begin
      fetch_redirect_pc = w_redirect_pc;
    end else if (start_redirect) begin
      fetch_redirect_pc = tcfg.start_pc;
    end else if (x_redirect) begin
      fetch_redirect_pc = x_redirect_pc;
    end else if (d_redirect) begin
      fetch_redirect_pc = d_redirect_pc;
    end else begin
      fetch_redirect    = empty_halt;
      fetch_redirect_pc = f1_pc;
    end
  end

  // Run control: halt at a boundary, start and resume, wfi sleep
  assign start_redirect = halted_q && tcfg.start;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halted_q   <= 1'b1;
      sleeping_q <= 1'b0;
    end else begin
      if (w_halt || empty_halt) begin
        halted_q   <= 1'b1;
        sleeping_q <= 1'b0;
      end else if (halted_q && !stop_q) begin
        halted_q <= 1'b0;
      end
      if (w_retire && w_ctrl_q.wfi && !wake) begin
        sleeping_q <= 1'b1;
      end else if (sleeping_q && wake) begin
        sleeping_q <= 1'b0;
      end
    end
  end

  // The NI sees the vector unit's idle flag through a register of the core,
  // because the flag already crosses from the sequencer. Nothing is dispatched
  // while halted, so the sample only delays the report by a cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) vec_idle_q <= 1'b0;
    else vec_idle_q <= vec_idle;
  end

  assign tcfg.stopped = halted_q && lsu_idle && !refill_busy && vec_idle_q;

  // Write-back
  always_comb begin
    if (w_ctrl_q.mul) begin
      w_wb_data = mul_result;
    end else if (w_ctrl_q.csr) begin
      w_wb_data = csr_rdata;
    end else if (w_ctrl_q.vxres) begin
      w_wb_data = vdisp.xres;
    end else if (w_mem) begin
      w_wb_data = lsu_rdata;
    end else begin
      w_wb_data = w_result_q;
    end
  end

  assign rf_we    = w_retire && w_ctrl_q.rd_we;
  assign rf_waddr = w_ctrl_q.rd;
  assign rf_wdata = w_wb_data;

  // Late bus errors, the scalar store latched ahead of a vector access
  logic       buserr_any;
  logic [1:0] buserr_kind;
  logic       buserr_more;

  assign buserr_any  = buserr || vdisp.bus_err;
  assign buserr_more = vdisp.bus_err && (buserr || vdisp.bus_err_more);

  always_comb begin
    if (buserr) begin
      buserr_kind = BUSERR_SCALAR_STORE;
    end else if (vdisp.bus_err_store) begin
      buserr_kind = BUSERR_VECTOR_STORE;
    end else begin
      buserr_kind = BUSERR_VECTOR_LOAD;
    end
  end

  // ==========================================================================
  // CSRs
  // ==========================================================================
  jv_core_csr #(
      .N_PMP(N_PMP)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hart_id_i     (hart_id_i),
      .addr_i        (w_instr_q[31:20]),
      .op_i          (w_instr_q[13:12]),
      .write_i       (csr_write),
      .operand_i     (w_result_q),
      .commit_i      (w_retire && w_ctrl_q.csr),
      .rdata_o       (csr_rdata),
      .illegal_o     (csr_illegal),
      .trap_i        (w_trap),
      .trap_irq_i    (w_irq),
      .trap_cause_i  (w_trap_cause),
      .trap_pc_i     (w_pc_q),
      .trap_tval_i   (w_trap_tval),
      .trap_vector_o (trap_vector),
      .mret_i        (w_retire && w_ctrl_q.mret),
      .mepc_o        (mepc),
      .retire_i      (w_retire),
      .irq_ext_i     (irq_ext_q),
      .mtip_i        (mtip),
      .msip_i        (msip),
      .buserr_i      (buserr_any),
      .buserr_kind_i (buserr_kind),
      .buserr_addr_i (buserr ? buserr_addr : vdisp.bus_err_addr),
      .buserr_more_i (buserr_more),
      .mtime_i       (mtime),
      .irq_take_o    (irq_take),
      .irq_cause_o   (irq_cause),
      .wake_o        (wake),
      .priv_o        (priv),
      .priv_data_m_o (priv_data_m),
      .tw_o          (mstatus_tw),
      .mstatus_o     (mstatus),
      .pmp_cfg_o     (pmp_cfg),
      .pmp_addr_o    (pmp_addr),
      .vset_i        (w_retire && w_ctrl_q.vset),
      .vset_vl_i     (w_result_q),
      .vset_vtype_i  (w_store_q),
      .vec_done_i    (w_retire && w_ctrl_q.vec),
      .vtrim_i       (w_retire && w_vtrim),
      .vtrim_vl_i    (64'(vchk_new_vl_q)),
      .vfault_i      (w_vfault),
      .vfault_vstart_i(vchk_vstart_q),
      .vxsat_set_i   (vdisp.vxsat_set),
      .vs_off_o      (vs_off),
      .vstart_o      (vstart),
      .vxrm_o        (vxrm),
      .vl_o          (vl),
      .vtype_o       (vtype)
  );

  // ==========================================================================
  // Vector dispatch
  // ==========================================================================
  assign vdisp.instr    = w_instr_q;
  assign vdisp.pc       = w_pc_q;
  assign vdisp.vtype    = vtype;
  assign vdisp.vl       = vl;
  assign vdisp.vstart   = vstart;
  assign vdisp.vxrm     = vxrm;
  assign vdisp.rs1      = w_result_q;
  assign vdisp.rs2      = w_store_q;
  assign vdisp.range_ok = w_vrange_ok;
  assign vdisp.pmp_cfg  = pmp_cfg;
  assign vdisp.pmp_addr = pmp_addr;
  assign vdisp.priv_m   = priv_data_m;

endmodule
