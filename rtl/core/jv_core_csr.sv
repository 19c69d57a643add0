// ============================================================================
// jv_core_csr.sv : Machine and user CSRs, traps and interrupts
// ============================================================================

module jv_core_csr
  import jv_core_pkg::*;
#(
    parameter int unsigned N_PMP = 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [63:0]            hart_id_i,

    // CSR instruction in W
    input  logic [11:0]            addr_i,
    input  logic [1:0]             op_i,
    input  logic                   write_i,
    input  logic [63:0]            operand_i,
    input  logic                   commit_i,
    output logic [63:0]            rdata_o,
    output logic                   illegal_o,

    // Traps and returns
    input  logic                   trap_i,
    input  logic                   trap_irq_i,
    input  logic [5:0]             trap_cause_i,
    // mepc holds word-aligned values only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [63:0]            trap_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [63:0]            trap_tval_i,
    output logic [63:0]            trap_vector_o,
    input  logic                   mret_i,
    output logic [63:0]            mepc_o,
    input  logic                   retire_i,

    // Interrupt sources
    input  logic                   irq_ext_i,
    input  logic                   mtip_i,
    input  logic                   msip_i,
    input  logic                   buserr_i,
    input  logic [1:0]             buserr_kind_i,
    input  logic [63:0]            buserr_addr_i,
    input  logic                   buserr_more_i,
    input  logic [63:0]            mtime_i,
    output logic                   irq_take_o,
    output logic [5:0]             irq_cause_o,
    output logic                   wake_o,

    // State seen by the pipeline
    output logic [1:0]             priv_o,
    output logic                   priv_data_m_o,
    output logic                   tw_o,
    output logic [63:0]            mstatus_o,
    output logic [N_PMP-1:0][7:0]  pmp_cfg_o,
    output logic [N_PMP-1:0][53:0] pmp_addr_o,

    // Vector state updates
    input  logic                   vset_i,
    input  logic [63:0]            vset_vl_i,
    input  logic [63:0]            vset_vtype_i,
    input  logic                   vec_done_i,
    input  logic                   vtrim_i,
    input  logic [63:0]            vtrim_vl_i,
    input  logic                   vfault_i,
    input  logic [7:0]             vfault_vstart_i,
    input  logic                   vxsat_set_i,

    // Vector CSRs
    output logic                   vs_off_o,
    output logic [63:0]            vstart_o,
    output logic [1:0]             vxrm_o,
    output logic [63:0]            vl_o,
    output logic [63:0]            vtype_o
);

  // ==========================================================================
  // Addresses
  // ==========================================================================
  localparam logic [11:0] CSR_VSTART     = 12'h008;
  localparam logic [11:0] CSR_VXSAT      = 12'h009;
  localparam logic [11:0] CSR_VXRM       = 12'h00A;
  localparam logic [11:0] CSR_VCSR       = 12'h00F;
  localparam logic [11:0] CSR_MSTATUS    = 12'h300;
  localparam logic [11:0] CSR_MISA       = 12'h301;
  localparam logic [11:0] CSR_MIE        = 12'h304;
  localparam logic [11:0] CSR_MTVEC      = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MSCRATCH   = 12'h340;
  localparam logic [11:0] CSR_MEPC       = 12'h341;
  localparam logic [11:0] CSR_MCAUSE     = 12'h342;
  localparam logic [11:0] CSR_MTVAL      = 12'h343;
  localparam logic [11:0] CSR_MIP        = 12'h344;
  localparam logic [11:0] CSR_PMPCFG0    = 12'h3A0;
  localparam logic [11:0] CSR_MBUSERRADDR  = 12'h7C0;
  localparam logic [11:0] CSR_MBUSERRCAUSE = 12'h7C1;
  localparam logic [11:0] CSR_MCYCLE     = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET   = 12'hB02;
  localparam logic [11:0] CSR_CYCLE      = 12'hC00;
  localparam logic [11:0] CSR_TIME       = 12'hC01;
  localparam logic [11:0] CSR_INSTRET    = 12'hC02;
  localparam logic [11:0] CSR_VL         = 12'hC20;
  localparam logic [11:0] CSR_VTYPE      = 12'hC21;
  localparam logic [11:0] CSR_VLENB      = 12'hC22;
  localparam logic [11:0] CSR_MVENDORID  = 12'hF11;
  localparam logic [11:0] CSR_MARCHID    = 12'hF12;
  localparam logic [11:0] CSR_MIMPID     = 12'hF13;
  localparam logic [11:0] CSR_MHARTID    = 12'hF14;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;

  // RV64 with A, I, M and U
  localparam logic [63:0] MISA_VALUE  = 64'h8000_0000_0010_1101;
  localparam logic [63:0] VLENB_VALUE = 64'd32;

  // Interrupt bits
  localparam int unsigned MIP_MSI    = 3;
  localparam int unsigned MIP_MTI    = 7;
  localparam int unsigned MIP_MEI    = 11;
  localparam int unsigned MIP_BUSERR = 16;
  localparam logic [63:0] MIE_MASK   = 64'h0001_0888;

  // ==========================================================================
  // State
  // ==========================================================================
  logic [1:0]             priv_q;
  logic                   mstatus_mie_q;
  logic                   mstatus_mpie_q;
  logic [1:0]             mstatus_mpp_q;
  logic                   mstatus_mprv_q;
  logic                   mstatus_tw_q;
  logic [63:0]            mie_q;
  logic [63:0]            mtvec_q;
  logic [2:0]             mcounteren_q;
  logic [63:0]            mscratch_q;
  logic [63:0]            mepc_q;
  logic [63:0]            mcause_q;
  logic [63:0]            mtval_q;
  logic [63:0]            mcycle_q;
  logic [63:0]            minstret_q;
  logic [N_PMP-1:0][7:0]  pmpcfg_q;
  logic [N_PMP-1:0][53:0] pmpaddr_q;
  logic [63:0]            buserr_addr_q;
  logic [1:0]             buserr_kind_q;
  logic                   buserr_overrun_q;
  logic [1:0]             mstatus_vs_q;
  logic [7:0]             vstart_q;
  logic                   vxsat_q;
  logic [1:0]             vxrm_q;
  logic [63:0]            vl_q;
  logic [63:0]            vtype_q;

  logic [63:0] mstatus;
  logic [63:0] mip;

  assign mstatus = {(mstatus_vs_q == 2'b11), 29'd0, 2'b10, 10'd0, mstatus_tw_q, 3'd0,
                    mstatus_mprv_q, 4'd0, mstatus_mpp_q, mstatus_vs_q, 1'b0, mstatus_mpie_q, 3'd0,
                    mstatus_mie_q, 3'd0};

  always_comb begin
    mip             = '0;
    mip[MIP_MSI]    = msip_i;
    mip[MIP_MTI]    = mtip_i;
    mip[MIP_MEI]    = irq_ext_i;
    mip[MIP_BUSERR] = (buserr_kind_q != 2'd0) || buserr_overrun_q;
  end

  // ==========================================================================
  // Read and legality
  // ==========================================================================
  logic        exists;
  logic        counter_denied;
  logic [63:0] rdata;
  logic        is_pmpaddr;
  logic        is_pmpcfg;
  logic [5:0]  pmp_index;

  assign is_pmpaddr = (addr_i[11:4] == 8'h3B) || (addr_i[11:4] == 8'h3C) ||
                      (addr_i[11:4] == 8'h3D) || (addr_i[11:4] == 8'h3E);
  assign is_pmpcfg  = (addr_i[11:4] == 8'h3A) && !addr_i[0];
  assign pmp_index  = addr_i[5:0] - 6'h30;

  always_comb begin
    exists = 1'b1;
    rdata  = '0;
    unique case (addr_i)
      CSR_VSTART:       rdata = {56'd0, vstart_q};
      CSR_VXSAT:        rdata = {63'd0, vxsat_q};
      CSR_VXRM:         rdata = {62'd0, vxrm_q};
      CSR_VCSR:         rdata = {61'd0, vxrm_q, vxsat_q};
      CSR_MSTATUS:      rdata = mstatus;
      CSR_MISA:         rdata = MISA_VALUE;
      CSR_MIE:          rdata = mie_q;
      CSR_MTVEC:        rdata = mtvec_q;
      CSR_MCOUNTEREN:   rdata = {61'd0, mcounteren_q};
      CSR_MSCRATCH:     rdata = mscratch_q;
      CSR_MEPC:         rdata = mepc_q;
      CSR_MCAUSE:       rdata = mcause_q;
      CSR_MTVAL:        rdata = mtval_q;
      CSR_MIP:          rdata = mip;
      CSR_MBUSERRADDR:  rdata = buserr_addr_q;
      CSR_MBUSERRCAUSE: rdata = {55'd0, buserr_overrun_q, 6'd0, buserr_kind_q};
      CSR_MCYCLE:       rdata = mcycle_q;
      CSR_MINSTRET:     rdata = minstret_q;
      CSR_CYCLE:        rdata = mcycle_q;
      CSR_TIME:         rdata = mtime_i;
      CSR_INSTRET:      rdata = minstret_q;
      CSR_VL:           rdata = vl_q;
      CSR_VTYPE:        rdata = vtype_q;
      CSR_VLENB:        rdata = VLENB_VALUE;
      CSR_MVENDORID:    rdata = '0;
      CSR_MARCHID:      rdata = '0;
      CSR_MIMPID:       rdata = '0;
      CSR_MHARTID:      rdata = hart_id_i;
      CSR_MCONFIGPTR:   rdata = '0;
      default: begin
        if (is_pmpcfg) begin
          rdata = (addr_i == CSR_PMPCFG0) ? 64'(pmpcfg_q) : '0;
        end else if (is_pmpaddr) begin
          rdata = (pmp_index < 6'(N_PMP)) ? {10'd0, pmpaddr_q[pmp_index[2:0]]} : '0;
        end else begin
          exists = 1'b0;
        end
      end
    endcase
  end

  always_comb begin
    counter_denied = 1'b0;
    if (priv_q == PRIV_U) begin
      unique case (addr_i)
        CSR_CYCLE:   counter_denied = !mcounteren_q[0];
        CSR_TIME:    counter_denied = !mcounteren_q[1];
        CSR_INSTRET: counter_denied = !mcounteren_q[2];
        default:     counter_denied = 1'b0;
      endcase
    end
  end

  // Vector CSRs trap while mstatus.VS is Off
  logic vector_csr;

  assign vector_csr = (addr_i == CSR_VSTART) || (addr_i == CSR_VXSAT) || (addr_i == CSR_VXRM) ||
                      (addr_i == CSR_VCSR) || (addr_i == CSR_VL) || (addr_i == CSR_VTYPE) ||
                      (addr_i == CSR_VLENB);

  assign rdata_o   = rdata;
  assign illegal_o = !exists || (priv_q < addr_i[9:8]) ||
                     (write_i && addr_i[11:10] == 2'b11) || counter_denied ||
                     (vector_csr && mstatus_vs_q == 2'b00);

  // ==========================================================================
  // Write value
  // ==========================================================================
  logic [63:0] wdata;
  logic        do_write;

  always_comb begin
    unique case (op_i)
      2'b01:   wdata = operand_i;
      2'b10:   wdata = rdata | operand_i;
      default: wdata = rdata & ~operand_i;
    endcase
  end

  assign do_write = commit_i && write_i;

  // PMP writes ignore locked entries and an address below a locked TOR entry
  function automatic logic [7:0] legal_pmpcfg(logic [7:0] value);
    logic [7:0] cfg;
    cfg = value & 8'h9F;
    if (!cfg[0]) begin
      cfg[1] = 1'b0;
    end
    return cfg;
  endfunction

  logic [N_PMP-1:0] addr_locked;

  always_comb begin
    for (int i = 0; i < N_PMP; i++) begin
      addr_locked[i] = pmpcfg_q[i][7];
      if (i + 1 < N_PMP) begin
        if (pmpcfg_q[(i + 1 < N_PMP) ? i + 1 : i][7] &&
            pmpcfg_q[(i + 1 < N_PMP) ? i + 1 : i][4:3] == 2'd1) begin
          addr_locked[i] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Interrupt selection
  // ==========================================================================
  logic [63:0] pending;
  logic        global_enable;

  assign pending       = mip & mie_q;
  assign global_enable = (priv_q == PRIV_U) || mstatus_mie_q;
  assign wake_o        = (pending != '0);
  assign irq_take_o    = global_enable && (pending != '0);

  always_comb begin
    if (pending[MIP_MEI]) begin
      irq_cause_o = IRQ_MEI;
    end else if (pending[MIP_MSI]) begin
      irq_cause_o = IRQ_MSI;
    end else if (pending[MIP_MTI]) begin
      irq_cause_o = IRQ_MTI;
    end else begin
      irq_cause_o = IRQ_BUSERR;
    end
  end

  always_comb begin
    if (trap_irq_i && mtvec_q[0]) begin
      trap_vector_o = {mtvec_q[63:2], 2'b00} + {56'd0, trap_cause_i, 2'b00};
    end else begin
      trap_vector_o = {mtvec_q[63:2], 2'b00};
    end
  end

  // ==========================================================================
  // Updates
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      priv_q         <= PRIV_M;
      mstatus_mie_q  <= 1'b0;
      mstatus_mpie_q <= 1'b0;
      mstatus_mpp_q  <= PRIV_U;
      mstatus_mprv_q <= 1'b0;
      mstatus_tw_q   <= 1'b0;
      mie_q          <= '0;
      mtvec_q        <= '0;
      mcounteren_q   <= '0;
      mscratch_q     <= '0;
      mepc_q         <= '0;
      mcause_q       <= '0;
      mtval_q        <= '0;
      mcycle_q       <= '0;
      minstret_q     <= '0;
      pmpcfg_q       <= '0;
      pmpaddr_q      <= '0;
      mstatus_vs_q   <= 2'b00;
      vstart_q       <= '0;
      vxsat_q        <= 1'b0;
      vxrm_q         <= '0;
      vl_q           <= '0;
      vtype_q        <= 64'h8000_0000_0000_0000;
    end else begin
      mcycle_q <= mcycle_q + 64'd1;
      if (retire_i) begin
        minstret_q <= minstret_q + 64'd1;
      end

      if (vxsat_set_i) begin
        vxsat_q <= 1'b1;
      end

      // Vector state written by an instruction marks it Dirty
      if (vset_i) begin
        vl_q         <= vset_vl_i;
        vtype_q      <= vset_vtype_i;
        vstart_q     <= '0;
        mstatus_vs_q <= 2'b11;
      end
      if (vec_done_i) begin
        vstart_q     <= '0;
        mstatus_vs_q <= 2'b11;
      end
      if (vtrim_i) begin
        vl_q <= vtrim_vl_i;
      end
      if (do_write && vector_csr) begin
        mstatus_vs_q <= 2'b11;
      end

      if (trap_i) begin
        if (vfault_i) begin
          vstart_q     <= vfault_vstart_i;
          mstatus_vs_q <= 2'b11;
        end
        priv_q         <= PRIV_M;
        mstatus_mpie_q <= mstatus_mie_q;
        mstatus_mie_q  <= 1'b0;
        mstatus_mpp_q  <= priv_q;
        mepc_q         <= {trap_pc_i[63:2], 2'b00};
        mcause_q       <= {trap_irq_i, 57'd0, trap_cause_i};
        mtval_q        <= trap_tval_i;
      end else if (mret_i) begin
        priv_q         <= mstatus_mpp_q;
        mstatus_mie_q  <= mstatus_mpie_q;
        mstatus_mpie_q <= 1'b1;
        mstatus_mpp_q  <= PRIV_U;
      end else if (do_write) begin
        unique case (addr_i)
          CSR_VSTART: vstart_q <= wdata[7:0];
          CSR_VXSAT:  vxsat_q  <= wdata[0];
          CSR_VXRM:   vxrm_q   <= wdata[1:0];
          CSR_VCSR: begin
            vxsat_q <= wdata[0];
            vxrm_q  <= wdata[2:1];
          end
          CSR_MSTATUS: begin
            mstatus_mie_q  <= wdata[3];
            mstatus_mpie_q <= wdata[7];
            mstatus_vs_q   <= wdata[10:9];
            mstatus_mpp_q  <= (wdata[12:11] == PRIV_M) ? PRIV_M : PRIV_U;
            mstatus_mprv_q <= wdata[17];
            mstatus_tw_q   <= wdata[21];
          end
          CSR_MIE:          mie_q          <= wdata & MIE_MASK;
          CSR_MTVEC:        mtvec_q        <= wdata & ~64'd2;
          CSR_MCOUNTEREN:   mcounteren_q   <= wdata[2:0];
          CSR_MSCRATCH:     mscratch_q     <= wdata;
          CSR_MEPC:         mepc_q         <= {wdata[63:2], 2'b00};
          CSR_MCAUSE:       mcause_q       <= wdata;
          CSR_MTVAL:        mtval_q        <= wdata;
          CSR_MCYCLE:       mcycle_q       <= wdata;
          CSR_MINSTRET:     minstret_q     <= wdata;
          CSR_PMPCFG0: begin
            for (int i = 0; i < N_PMP; i++) begin
              if (!pmpcfg_q[i][7]) begin
                pmpcfg_q[i] <= legal_pmpcfg(wdata[8*i+:8]);
              end
            end
          end
          default: begin
            if (is_pmpaddr && pmp_index < 6'(N_PMP) && !addr_locked[pmp_index[2:0]]) begin
              pmpaddr_q[pmp_index[2:0]] <= wdata[53:0];
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Bus-error state
  // ==========================================================================
  logic        buserr_addr_write;
  logic        buserr_cause_write;
  logic [63:0] buserr_addr_base;
  logic [1:0]  buserr_kind_base;
  logic        buserr_overrun_base;
  logic        buserr_empty;

  assign buserr_addr_write  = do_write && (addr_i == CSR_MBUSERRADDR);
  assign buserr_cause_write = do_write && (addr_i == CSR_MBUSERRCAUSE);

  // An error in the cycle of a CSR write is applied to the written value, so
  // that a write of zero never discards it.
  assign buserr_addr_base    = buserr_addr_write ? wdata : buserr_addr_q;
  assign buserr_kind_base    = buserr_cause_write ? wdata[1:0] : buserr_kind_q;
  assign buserr_overrun_base = buserr_cause_write ? wdata[8] : buserr_overrun_q;
  assign buserr_empty        = (buserr_kind_base == 2'd0) && !buserr_overrun_base;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buserr_addr_q    <= '0;
      buserr_kind_q    <= '0;
      buserr_overrun_q <= 1'b0;
    end else if (buserr_i && buserr_empty) begin
      buserr_addr_q    <= buserr_addr_i;
      buserr_kind_q    <= buserr_kind_i;
      buserr_overrun_q <= buserr_more_i;
    end else begin
      buserr_addr_q    <= buserr_addr_base;
      buserr_kind_q    <= buserr_kind_base;
      buserr_overrun_q <= buserr_overrun_base || buserr_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign priv_o        = priv_q;
  assign priv_data_m_o = (priv_q == PRIV_M) && !(mstatus_mprv_q && mstatus_mpp_q == PRIV_U);
  assign tw_o          = mstatus_tw_q;
  assign mstatus_o     = mstatus;
  assign mepc_o        = mepc_q;
  assign pmp_cfg_o     = pmpcfg_q;
  assign pmp_addr_o    = pmpaddr_q;
  assign vs_off_o      = (mstatus_vs_q == 2'b00);
  assign vstart_o      = {56'd0, vstart_q};
  assign vxrm_o        = vxrm_q;
  assign vl_o          = vl_q;
  assign vtype_o       = vtype_q;

endmodule
