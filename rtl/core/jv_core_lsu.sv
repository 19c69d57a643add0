// ============================================================================
// jv_core_lsu.sv : Scalar load-store unit, M and W stages
// ============================================================================

module jv_core_lsu
  import jv_pkg::*;
  import jv_core_pkg::*;
#(
    parameter int unsigned N_PMP = 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Only the window fields are used; partition id and bank list are the NI's
    /* verilator lint_off UNUSEDSIGNAL */
    input  part_cfg_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [N_PMP-1:0][7:0]  pmp_cfg_i,
    input  logic [N_PMP-1:0][53:0] pmp_addr_i,
    input  logic                   priv_data_m_i,
    input  logic                   flush_i,

    // M stage
    input  logic                   m_valid_i,
    input  mem_kind_e              m_kind_i,
    input  logic [1:0]             m_size_i,
    input  logic [63:0]            m_addr_i,
    input  logic                   m_advance_i,
    input  logic                   m_hold_i,
    output region_e                m_region_o,
    output exc_t                   m_exc_o,
    output logic                   m_stall_o,

    // W stage
    input  logic                   w_go_i,
    input  mem_kind_e              w_kind_i,
    input  region_e                w_region_i,
    input  logic [1:0]             w_size_i,
    input  logic                   w_unsigned_i,
    input  op_e                    w_amo_op_i,
    input  logic [63:0]            w_addr_i,
    input  logic [63:0]            w_store_data_i,
    input  logic                   w_advance_i,
    output logic                   w_done_o,
    output logic                   w_started_o,
    output logic                   w_error_o,
    output logic                   w_retry_o,
    output logic [63:0]            w_rdata_o,

    // Reservation, ordering and status
    input  logic                   clear_reservation_i,
    output logic                   posted_empty_o,
    output logic                   idle_o,
    output logic                   buserr_o,
    output logic [63:0]            buserr_addr_o,

    // Tile registers
    output logic                   mtip_o,
    output logic                   msip_o,
    output logic [63:0]            mtime_o,

    jv_tcm_if.requester            tcm,
    jv_mem_if.requester            dmem
);

  // ==========================================================================
  // M stage: region decode, alignment and PMP
  // ==========================================================================
  logic [31:0] m_low;
  logic        m_high_zero;
  logic [27:0] shared_limit;
  logic [30:0] dram_limit;
  logic [4:0]  dram_log2;
  region_e     m_region;
  logic        m_misaligned;
  logic        m_is_load;
  logic        m_atomic;
  logic        m_pmp_ok;
  logic [63:0] m_last;

  assign m_low       = m_addr_i[31:0];
  assign m_high_zero = (m_addr_i[63:32] == '0);
  assign dram_log2   = cfg_i.dram_log2;

  // Window limits as masks of the offset bits that must be zero
  always_comb begin
    shared_limit = '1;
    for (int b = 0; b < 5; b++) begin
      if (cfg_i.bank_log2 == 3'(b)) begin
        shared_limit = ~((28'd1 << (17 + b)) - 28'd1);
      end
    end
    if (dram_log2 >= 5'd31) begin
      dram_limit = '0;
    end else begin
      dram_limit = ~((31'd1 << dram_log2) - 31'd1);
    end
  end

  always_comb begin
    m_region = RGN_NONE;
    if (m_high_zero) begin
      if (m_low[31:16] == TCM_BASE[31:16]) begin
        m_region = RGN_TCM;
      end else if (m_low[31:12] == TREG_BASE[31:12]) begin
        m_region = RGN_TREG;
      end else if (cfg_i.valid && m_low[31:16] == SYNC_BASE[31:16]) begin
        m_region = RGN_SYNC;
      end else if (cfg_i.valid && m_low[31:28] == SMEM_BASE[31:28] && cfg_i.bank_log2 <= 3'd4 &&
                   (m_low[27:0] & shared_limit) == '0) begin
        m_region = RGN_SHARED;
      end else if (cfg_i.valid && cfg_i.dram_en && m_low[31] &&
                   (m_low[30:0] & dram_limit) == '0) begin
        m_region = RGN_DRAM;
      end
    end
  end

  assign m_is_load = (m_kind_i == MEM_LOAD) || (m_kind_i == MEM_LR);
  assign m_atomic  = (m_kind_i == MEM_AMO) || (m_kind_i == MEM_LR) || (m_kind_i == MEM_SC);
  assign m_last    = {m_addr_i[63:3], m_addr_i[2:0] | ((3'd1 << m_size_i) - 3'd1)};

  always_comb begin
    unique case (m_size_i)
      2'd0:    m_misaligned = 1'b0;
      2'd1:    m_misaligned = m_addr_i[0];
      2'd2:    m_misaligned = m_addr_i[1:0] != 2'd0;
      default: m_misaligned = m_addr_i[2:0] != 3'd0;
    endcase
  end

  jv_pmp_check #(
      .N_ENTRIES(N_PMP)
  ) u_pmp (
      .cfg_i   (pmp_cfg_i),
      .addr_i  (pmp_addr_i),
      .priv_m_i(priv_data_m_i),
      .lo_i    (m_addr_i),
      .hi_i    (m_last),
      .need_r_i(m_is_load),
      .need_w_i(!m_is_load),
      .need_x_i(1'b0),
      .ok_o    (m_pmp_ok)
  );

  always_comb begin
    m_exc_o       = '0;
    m_exc_o.tval  = m_addr_i;
    m_exc_o.cause = m_is_load ? EXC_LACCESS : EXC_SACCESS;
    if (m_kind_i != MEM_NONE) begin
      if (m_misaligned) begin
        m_exc_o.valid = 1'b1;
        m_exc_o.cause = m_is_load ? EXC_LADDR_MISALIGN : EXC_SADDR_MISALIGN;
      end else if (!m_pmp_ok) begin
        m_exc_o.valid = 1'b1;
      end else if (m_region == RGN_NONE ||
                   (m_atomic && m_region != RGN_TCM && m_region != RGN_SHARED)) begin
        // LR outside its regions is a load access fault, AMO and SC a store one
        m_exc_o.valid = 1'b1;
      end
    end
  end

  assign m_region_o = m_region;

  // ==========================================================================
  // TCM port
  // ==========================================================================
  // Loads read the TCM from M, in parallel with the checks; a load that
  // faults or is flushed has its response dropped. Writes and AMOs go out
  // from W once the instruction can no longer be cancelled.
  localparam int unsigned TQ_DEPTH = 4;

  logic [TQ_DEPTH-1:0] tq_keep_q;
  logic [2:0]          tq_count_q;
  logic                m_issued_q;
  logic                w_tcm_sent_q;
  logic                m_tcm_need;
  logic                m_tcm_want;
  logic                m_tcm_fire;
  logic                w_tcm_want;
  logic                w_tcm_fire;
  logic                tq_push;
  logic                tq_push_keep;
  logic                tq_pop;
  logic                tq_head_keep;
  logic                reservation_hit;
  logic                w_tcm_region;
  logic [7:0]          w_mask;
  logic [63:0]         w_wdata;

  assign w_tcm_region = (w_region_i == RGN_TCM);

  always_comb begin
    unique case (w_size_i)
      2'd0:    w_mask = 8'h01 << w_addr_i[2:0];
      2'd1:    w_mask = 8'h03 << w_addr_i[2:0];
      2'd2:    w_mask = 8'h0F << w_addr_i[2:0];
      default: w_mask = 8'hFF;
    endcase
  end

  assign w_wdata = w_store_data_i << {w_addr_i[2:0], 3'b000};

  // A TCM load waits in M while an older vector store has requests unsent
  assign m_tcm_need = m_valid_i && m_is_load && m_region == RGN_TCM && !m_misaligned &&
                      !m_issued_q;
  assign m_tcm_want = m_tcm_need && !m_hold_i;
  assign w_tcm_want = w_go_i && w_tcm_region && !w_tcm_sent_q &&
                      ((w_kind_i == MEM_STORE) || (w_kind_i == MEM_AMO) ||
                       (w_kind_i == MEM_SC && reservation_hit));

  assign tq_push      = tcm.req_valid && tcm.req_ready;
  assign w_tcm_fire   = tq_push && w_tcm_want;
  assign m_tcm_fire   = tq_push && !w_tcm_want;
  assign tq_push_keep = w_tcm_want ? (w_kind_i == MEM_AMO) : !flush_i;
  assign tq_pop       = tcm.rsp_valid;
  assign tq_head_keep = tq_keep_q[0];

  always_comb begin
    tcm.req_valid = (tq_count_q < 3'(TQ_DEPTH)) && (w_tcm_want || m_tcm_want);
    tcm.req_addr  = w_tcm_want ? w_addr_i[TCM_ADDR_W-1:0] : m_addr_i[TCM_ADDR_W-1:0];
    tcm.req_size  = w_tcm_want ? size_e'({1'b0, w_size_i}) : size_e'({1'b0, m_size_i});
    tcm.req_wdata = w_wdata;
    tcm.req_wmask = w_tcm_want ? w_mask : 8'h00;
    if (!w_tcm_want) begin
      tcm.req_op = TOP_READ;
    end else if (w_kind_i == MEM_AMO) begin
      tcm.req_op = tcm_op_e'(w_amo_op_i[3:0]);
    end else begin
      tcm.req_op = TOP_WRITE;
    end
  end

  // Outstanding TCM responses, oldest first; keep marks the one W waits on
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tq_keep_q  <= '0;
      tq_count_q <= '0;
    end else begin
      logic [TQ_DEPTH-1:0] keep;
      logic [2:0]          count;
      keep  = tq_keep_q;
      count = tq_count_q;
      if (tq_pop) begin
        keep  = keep >> 1;
        count = count - 3'd1;
      end
      if (flush_i) begin
        keep = '0;
      end
      if (tq_push) begin
        keep[count[1:0]] = tq_push_keep;
        count            = count + 3'd1;
      end
      tq_keep_q  <= keep;
      tq_count_q <= count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m_issued_q   <= 1'b0;
      w_tcm_sent_q <= 1'b0;
    end else begin
      if (m_advance_i || flush_i) begin
        m_issued_q <= 1'b0;
      end else if (m_tcm_fire) begin
        m_issued_q <= 1'b1;
      end
      if (w_advance_i || flush_i) begin
        w_tcm_sent_q <= 1'b0;
      end else if (w_tcm_fire) begin
        w_tcm_sent_q <= 1'b1;
      end
    end
  end

  // The order hold arrives late from the vector unit, so it enters the stall
  // in its last gate. The rest is m_tcm_need && !m_tcm_fire.
  logic m_tcm_slot;

  assign m_tcm_slot = (tq_count_q < 3'(TQ_DEPTH)) && tcm.req_ready && !w_tcm_want;
  assign m_stall_o  = m_tcm_need && (m_hold_i || !m_tcm_slot);

  // ==========================================================================
  // Remote port
  // ==========================================================================
  localparam int unsigned RQ_DEPTH = 4;

  logic        w_remote;
  logic        w_posted;
  logic        w_remote_want;
  logic        w_req_sent_q;
  logic        dmem_fire;
  logic        rq_push_ready;
  logic        rq_pop_valid;
  logic [64:0] rq_pop_data;
  logic [2:0]  rq_count;
  logic [5:0]  posted_count_q;
  logic        rsp_fire;
  logic        rsp_posted;
  logic        sync_hold;

  assign w_remote = (w_region_i == RGN_SYNC) || (w_region_i == RGN_SHARED) ||
                    (w_region_i == RGN_DRAM);
  assign w_posted = (w_kind_i == MEM_STORE) && (w_region_i != RGN_SYNC);

  // Sync accesses are strongly ordered behind every posted store
  assign sync_hold = (w_region_i == RGN_SYNC) && (posted_count_q != '0);

  assign w_remote_want = w_go_i && w_remote && (w_kind_i != MEM_NONE) && !w_req_sent_q && !sync_hold &&
                         !(w_kind_i == MEM_SC && !reservation_hit);

  assign dmem.req_valid = w_remote_want && rq_push_ready;
  assign dmem.req_addr  = w_addr_i[31:0];
  assign dmem.req_size  = size_e'({1'b0, w_size_i});
  assign dmem.req_wdata = w_wdata;
  assign dmem.req_wmask = ((w_kind_i == MEM_LOAD) || (w_kind_i == MEM_LR)) ? 8'h00 : w_mask;

  always_comb begin
    unique case (w_kind_i)
      MEM_STORE: dmem.req_op = OP_WRITE;
      MEM_AMO:   dmem.req_op = w_amo_op_i;
      MEM_LR:    dmem.req_op = OP_LR;
      MEM_SC:    dmem.req_op = OP_SC;
      default:   dmem.req_op = OP_READ;
    endcase
  end

  assign dmem_fire = dmem.req_valid && dmem.req_ready;

  jv_fifo #(
      .WIDTH(65),
      .DEPTH(RQ_DEPTH)
  ) u_remote_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dmem_fire),
      .push_ready_o(rq_push_ready),
      .push_data_i ({w_posted, w_addr_i}),
      .pop_valid_o (rq_pop_valid),
      .pop_ready_i (rsp_fire),
      .pop_data_o  (rq_pop_data),
      .count_o     (rq_count)
  );

  assign dmem.rsp_ready = 1'b1;
  assign rsp_fire       = dmem.rsp_valid && rq_pop_valid;
  assign rsp_posted     = rq_pop_data[64];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_req_sent_q   <= 1'b0;
      posted_count_q <= '0;
    end else begin
      if (w_advance_i || flush_i) begin
        w_req_sent_q <= 1'b0;
      end else if (dmem_fire) begin
        w_req_sent_q <= 1'b1;
      end
      posted_count_q <= posted_count_q + 6'(dmem_fire && w_posted) - 6'(rsp_fire && rsp_posted);
    end
  end

  // Errors on posted stores become the bus-error interrupt
  assign buserr_o      = rsp_fire && rsp_posted && (dmem.rsp_status != ST_OK);
  assign buserr_addr_o = rq_pop_data[63:0];

  // ==========================================================================
  // Tile registers
  // ==========================================================================
  logic [63:0] mtime_q;
  logic [63:0] mtimecmp_q;
  logic        msip_q;
  logic        mtip_q;
  logic        treg_write;
  logic [63:0] treg_rdata;
  logic [63:0] bytes_mask;

  assign treg_write = w_go_i && (w_region_i == RGN_TREG) && (w_kind_i == MEM_STORE);

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      bytes_mask[8*i+:8] = {8{w_mask[i]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mtime_q    <= '0;
      mtimecmp_q <= '1;
      msip_q     <= 1'b0;
      mtip_q     <= 1'b0;
    end else begin
      mtime_q <= mtime_q + 64'd1;
      mtip_q  <= (mtime_q >= mtimecmp_q);
      if (treg_write) begin
        unique case (w_addr_i[11:3])
          9'(TREG_MTIME >> 3):    mtime_q    <= (mtime_q & ~bytes_mask) | (w_wdata & bytes_mask);
          9'(TREG_MTIMECMP >> 3): mtimecmp_q <= (mtimecmp_q & ~bytes_mask) | (w_wdata & bytes_mask);
          9'(TREG_MSIP >> 3): begin
            if (w_mask[0]) begin
              msip_q <= w_wdata[0];
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    unique case (w_addr_i[11:3])
      9'(TREG_MTIME >> 3):    treg_rdata = mtime_q;
      9'(TREG_MTIMECMP >> 3): treg_rdata = mtimecmp_q;
      9'(TREG_MSIP >> 3):     treg_rdata = {63'd0, msip_q};
      default:                treg_rdata = '0;
    endcase
  end

  assign mtip_o  = mtip_q;
  assign msip_o  = msip_q;
  assign mtime_o = mtime_q;

  // ==========================================================================
  // Reservation
  // ==========================================================================
  logic        res_valid_q;
  logic [63:0] res_addr_q;

  assign reservation_hit = res_valid_q && (res_addr_q == w_addr_i);

  // ==========================================================================
  // W stage completion
  // ==========================================================================
  logic [63:0] raw;
  logic [63:0] shifted;
  logic        tcm_rsp_mine;
  logic        remote_rsp_mine;
  logic        sc_local_fail;

  // A load that read the TCM from M can see its data return while an older
  // instruction still holds W, so that data waits in a holding register.
  logic        hold_valid_q;
  logic [63:0] hold_data_q;
  logic        w_tcm_consumer;
  logic        rsp_keep;

  assign rsp_keep       = tq_pop && tq_head_keep;
  assign w_tcm_consumer = w_go_i && w_tcm_region &&
                          ((w_kind_i == MEM_LOAD) || (w_kind_i == MEM_LR) ||
                           (w_kind_i == MEM_AMO && w_tcm_sent_q));
  assign tcm_rsp_mine   = w_tcm_consumer && (hold_valid_q || rsp_keep);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (flush_i) begin
      hold_valid_q <= 1'b0;
    end else if (rsp_keep && (hold_valid_q || !w_tcm_consumer)) begin
      hold_valid_q <= 1'b1;
    end else if (tcm_rsp_mine) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_keep && (hold_valid_q || !w_tcm_consumer)) begin
      hold_data_q <= tcm.rsp_rdata;
    end
  end
  assign remote_rsp_mine = rsp_fire && !rsp_posted;
  assign sc_local_fail   = (w_kind_i == MEM_SC) && !reservation_hit;

  always_comb begin
    w_done_o  = 1'b0;
    w_error_o = 1'b0;
    w_retry_o = 1'b0;
    raw       = '0;
    if (w_go_i && w_kind_i != MEM_NONE) begin
      unique case (w_region_i)
        RGN_TCM: begin
          raw = hold_valid_q ? hold_data_q : tcm.rsp_rdata;
          unique case (w_kind_i)
            MEM_STORE: w_done_o = w_tcm_fire || w_tcm_sent_q;
            MEM_SC:    w_done_o = sc_local_fail || w_tcm_fire || w_tcm_sent_q;
            default:   w_done_o = tcm_rsp_mine;
          endcase
        end
        RGN_TREG: begin
          raw      = treg_rdata;
          w_done_o = 1'b1;
        end
        default: begin
          raw = w_addr_i[3] ? dmem.rsp_data[127:64] : dmem.rsp_data[63:0];
          if (w_posted) begin
            w_done_o = dmem_fire;
          end else if (sc_local_fail) begin
            w_done_o = 1'b1;
          end else if (remote_rsp_mine) begin
            w_done_o  = (dmem.rsp_status == ST_OK);
            w_error_o = (dmem.rsp_status == ST_ERR);
            w_retry_o = (dmem.rsp_status != ST_OK) && (dmem.rsp_status != ST_ERR);
          end
        end
      endcase
    end
  end

  assign shifted = raw >> {w_addr_i[2:0], 3'b000};

  always_comb begin
    if (w_kind_i == MEM_SC) begin
      w_rdata_o = {63'd0, sc_local_fail || (w_region_i != RGN_TCM && shifted[0])};
    end else begin
      unique case (w_size_i)
        2'd0:    w_rdata_o = w_unsigned_i ? {56'd0, shifted[7:0]} : {{56{shifted[7]}}, shifted[7:0]};
        2'd1:    w_rdata_o = w_unsigned_i ? {48'd0, shifted[15:0]} :
                                            {{48{shifted[15]}}, shifted[15:0]};
        2'd2:    w_rdata_o = w_unsigned_i ? {32'd0, shifted[31:0]} :
                                            {{32{shifted[31]}}, shifted[31:0]};
        default: w_rdata_o = shifted;
      endcase
    end
  end

  // A request shown to a port is not withdrawn, so W counts as started
  logic presented_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      presented_q <= 1'b0;
    end else if (w_advance_i || flush_i) begin
      presented_q <= 1'b0;
    end else if ((dmem.req_valid && !dmem.req_ready) || (w_tcm_want && !w_tcm_fire)) begin
      presented_q <= 1'b1;
    end
  end

  assign w_started_o = w_req_sent_q || w_tcm_sent_q || presented_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_addr_q  <= '0;
    end else if (clear_reservation_i) begin
      res_valid_q <= 1'b0;
    end else if (w_done_o && w_kind_i == MEM_LR) begin
      res_valid_q <= 1'b1;
      res_addr_q  <= w_addr_i;
    end else if (w_go_i && w_kind_i == MEM_SC && (w_done_o || w_error_o || w_retry_o)) begin
      res_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign posted_empty_o = (posted_count_q == '0);
  assign idle_o         = (rq_count == '0) && (tq_count_q == '0);

endmodule
