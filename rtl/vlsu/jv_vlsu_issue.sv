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
    input  logic [  VLEN-1:0] sr_data_i,

    output logic                                     tcm_valid_o,
    input  logic                                     tcm_ready_i,
    output jv_pkg::tcm_op_e                          tcm_op_o,
    output logic            [jv_pkg::TCM_ADDR_W-1:0] tcm_addr_o,
    output logic            [              VLEN-1:0] tcm_wdata_o,
    output logic            [           GROUP_B-1:0] tcm_wmask_o,
    input  logic                                     tcm_credit_i,

    output logic                       mem_valid_o,
    input  logic                       mem_ready_i,
    output jv_pkg::op_e                mem_op_o,
    output jv_pkg::size_e              mem_size_o,
    output logic          [      31:0] mem_addr_o,
    output logic          [WORD_W-1:0] mem_wdata_o,
    output logic          [WORD_B-1:0] mem_wmask_o,
    input  logic                       outst_ready_i,
    output outst_t                     outst_o,

    output logic ret_valid_o,
    input  logic ret_ready_i,
    output ret_t ret_o,

    output logic  issued_o,
    output slot_t issued_slot_o,
    output logic  sent_o,
    output slot_t sent_slot_o,
    output logic  consumed_o,
    output slot_t consumed_slot_o,
    output logic  busy_o
);

  import jv_pkg::*;

  // ==========================================================================
  // Check stage
  // ==========================================================================
  // Each stage reads only some fields of the slot and configuration
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t               acmd;
  logic      [        2:0] a_size_mask;
  logic      [       63:0] a_last;
  logic                    a_misaligned;
  logic                    a_high_zero;
  logic                    a_in_tcm;
  logic                    a_in_shared;
  logic                    a_in_dram;
  logic                    a_pmp_ok;
  logic      [       27:0] shared_limit;
  logic      [       30:0] dram_limit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [N_SLOTS-1:0] fault_q;

  assign acmd         = cmds_i[item_i.slot];
  assign a_size_mask  = 3'((4'd1 << acmd.elem_log2) - 4'd1);
  assign a_last       = {item_i.addr[63:3], item_i.addr[2:0] | a_size_mask};
  assign a_misaligned = (item_i.addr[2:0] & a_size_mask) != '0;
  assign a_high_zero  = (item_i.addr[63:32] == '0);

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

  assign a_in_tcm = a_high_zero && (item_i.addr[31:16] == TCM_BASE[31:16]);
  assign a_in_shared = a_high_zero && cfg_i.valid && (item_i.addr[31:28] == SMEM_BASE[31:28]) &&
                       (cfg_i.bank_log2 <= 3'd4) && ((item_i.addr[27:0] & shared_limit) == '0);
  assign a_in_dram   = a_high_zero && cfg_i.valid && cfg_i.dram_en && item_i.addr[31] &&
                       ((item_i.addr[30:0] & dram_limit) == '0);

  jv_pmp_check #(
      .N_ENTRIES(N_PMP)
  ) u_pmp (
      .cfg_i   (pmp_cfg_i),
      .addr_i  (pmp_addr_i),
      .priv_m_i(priv_m_i),
      .lo_i    (item_i.addr),
      .hi_i    (a_last),
      .need_r_i(!acmd.store),
      .need_w_i(acmd.store),
      .need_x_i(1'b0),
      .ok_o    (a_pmp_ok)
  );

  logic  c_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  item_t c_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  c_go;
  logic  c_free;
  logic  a_drop;
  logic  a_fault;
  logic  a_probe;
  logic  a_pass;
  logic  a_report_pass;

  assign c_free = !c_valid_q || c_go;
  assign a_drop = item_valid_i && (item_i.kind != IT_END) && fault_q[item_i.slot];
  assign a_fault = item_valid_i && !a_drop && (item_i.kind == IT_ELEM) && acmd.check &&
                   (a_misaligned || !(a_in_tcm || a_in_shared || a_in_dram) || !a_pmp_ok);
  assign a_probe = item_valid_i && !a_drop && !a_fault && item_i.probe && (item_i.kind == IT_ELEM);
  assign a_pass = item_valid_i && !a_drop && !a_fault && !a_probe && c_free;
  assign a_report_pass = a_pass && (item_i.kind == IT_END) && acmd.check && !fault_q[item_i.slot];

  assign item_ready_o = a_drop || a_fault || a_probe || c_free;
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
        fault_q[item_i.slot] <= 1'b1;
      end
      chk_valid_o <= a_fault || a_report_pass;
    end
  end

  // Fault-only-first trims vl at any element above zero
  always_ff @(posedge clk_i) begin
    if (a_fault || a_report_pass) begin
      chk_fault_o  <= a_fault && !(acmd.ff && item_i.elem != '0);
      chk_trim_o   <= a_fault && acmd.ff && item_i.elem != '0;
      chk_vstart_o <= item_i.elem;
      chk_addr_o   <= item_i.addr;
      chk_slot_o   <= item_i.slot;
      if (a_misaligned) begin
        chk_cause_o <= acmd.store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
      end else begin
        chk_cause_o <= acmd.store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (a_pass) begin
      c_valid_q <= 1'b1;
    end else if (c_go) begin
      c_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_pass) begin
      c_q <= item_i;
      if (item_i.kind == IT_ELEM) begin
        c_q.remote <= !a_in_tcm;
      end
    end
  end

  // ==========================================================================
  // Store data
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t               icmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    is_store;
  logic      [       63:0] lane_word;
  logic      [        2:0] lane_byte;
  logic      [       63:0] elem_value;
  logic      [       63:0] elem_dword;
  logic      [        7:0] elem_bytes;
  logic      [ WORD_B-1:0] elem_mask;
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
  assign lane_word  = sr_data_i[64*c_q.pos[1:0]+:64];
  assign lane_byte  = 3'(c_q.pos[4:2] << icmd.elem_log2);
  assign elem_bytes = 8'((9'd1 << (4'd1 << icmd.elem_log2)) - 9'd1);

  always_comb begin
    logic [63:0] shifted;
    shifted = lane_word >> {lane_byte, 3'd0};
    elem_value = '0;
    if (icmd.layout == EW_1) begin
      for (int t = 0; t < 8; t++) begin
        elem_value[t] = sr_data_i[64*(t%4)+2*c_q.pos+(t/4)];
      end
    end else begin
      for (int b = 0; b < 8; b++) begin
        elem_value[8*b+:8] = elem_bytes[b] ? shifted[8*b+:8] : 8'd0;
      end
    end
  end

  assign elem_dword = elem_value << {c_q.addr[2:0], 3'd0};
  assign elem_mask = WORD_B'(elem_bytes) << c_q.addr[5:0];

  assign group_mem = c_q.group ? lane_to_mem(sr_data_i, icmd.layout) : '0;
  assign group_be = c_q.group ? c_q.be : '0;
  assign prev_be = c_q.first ? '0 : prev_be_q;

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
  logic               is_chunk;
  logic               quiet;
  logic               c_end;
  logic               c_remote;
  logic               c_tcm;
  logic               need_sr;
  logic               need_ret;
  logic               res_ok;
  logic               same_word;
  logic               merge;
  logic               send;
  logic               pend_free;
  logic  [WORD_W-1:0] item_wdata;
  logic  [WORD_B-1:0] item_wmask;

  logic               pend_valid_q;
  logic               offered_q;
  slot_t              pend_slot_q;
  logic               pend_store_q;
  logic  [      31:0] pend_addr_q;
  size_e              pend_size_q;
  logic  [ USE_W-1:0] pend_uses_q;
  logic  [WORD_W-1:0] pend_data_q;
  logic  [WORD_B-1:0] pend_mask_q;

  assign is_chunk = (c_q.kind == IT_CHUNK);
  assign c_end = c_valid_q && (c_q.kind == IT_END);
  assign quiet = c_q.phantom || (is_store && (is_chunk ? (chunk_mask == '0) : 1'b0));
  assign c_remote = c_valid_q && !c_end && c_q.remote && !quiet;
  assign c_tcm = c_valid_q && !c_end && !c_q.remote && !quiet;
  assign need_sr = c_valid_q && is_store && (c_q.kind == IT_ELEM || (is_chunk && c_q.group));
  assign need_ret = c_valid_q && !is_store;
  assign res_ok   = (!need_sr || sr_gnt_i) && (!need_ret || ret_ready_i) &&
                    (!(c_tcm && !is_store) || tcm_credit_i);

  assign sr_req_o = need_sr;
  assign sr_id_o = icmd.id;
  assign sr_reg_o = c_q.vreg;

  always_comb begin
    if (is_chunk) begin
      item_wdata = {chunk_data, chunk_data};
      item_wmask = c_q.addr[5] ? {chunk_mask, {GROUP_B{1'b0}}} : {{GROUP_B{1'b0}}, chunk_mask};
    end else begin
      item_wdata = {8{elem_dword}};
      item_wmask = elem_mask;
    end
  end

  // An offered request stays unchanged until taken
  assign same_word = pend_valid_q && (pend_slot_q == c_q.slot) && (pend_addr_q[31:6] == c_q.addr[31:6]);
  assign merge = c_remote && same_word && !offered_q && (pend_uses_q != '1);
  assign mem_valid_o = pend_valid_q && outst_ready_i && !(merge && res_ok);
  assign send = mem_valid_o && mem_ready_i;
  assign pend_free = !pend_valid_q || send;

  always_comb begin
    c_go        = 1'b0;
    tcm_valid_o = 1'b0;
    if (c_valid_q && res_ok) begin
      if (c_end) begin
        c_go = pend_free;
      end else if (c_tcm) begin
        tcm_valid_o = pend_free;
        c_go        = pend_free && tcm_ready_i;
      end else if (c_remote) begin
        c_go = merge || pend_free;
      end else begin
        c_go = 1'b1;
      end
    end
  end

  assign tcm_op_o    = is_store ? TOP_WRITE : TOP_READ;
  assign tcm_addr_o  = {c_q.addr[TCM_ADDR_W-1:5], 5'd0};
  assign tcm_wdata_o = is_chunk ? chunk_data : {4{elem_dword}};
  assign tcm_wmask_o = is_chunk ? chunk_mask : (c_q.addr[5] ? elem_mask[63:32] : elem_mask[31:0]);

  // Pending remote request, merged with its neighbours in the same word
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      offered_q    <= 1'b0;
    end else begin
      offered_q <= mem_valid_o && !mem_ready_i;
      if (c_go && c_remote && !merge) begin
        pend_valid_q <= 1'b1;
      end else if (send) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_go && c_remote) begin
      if (merge) begin
        pend_size_q <= SZ_64;
        pend_addr_q <= {pend_addr_q[31:6], 6'd0};
        pend_uses_q <= pend_uses_q + 1'b1;
        pend_mask_q <= pend_mask_q | item_wmask;
        for (int b = 0; b < WORD_B; b++) begin
          if (item_wmask[b]) begin
            pend_data_q[8*b+:8] <= item_wdata[8*b+:8];
          end
        end
      end else begin
        pend_slot_q  <= c_q.slot;
        pend_store_q <= is_store;
        pend_addr_q  <= is_chunk ? {c_q.addr[31:6], 6'd0} : c_q.addr[31:0];
        pend_size_q  <= is_chunk ? SZ_64 : size_e'({1'b0, icmd.elem_log2});
        pend_uses_q  <= USE_W'(!is_store);
        pend_data_q  <= item_wdata;
        pend_mask_q  <= item_wmask;
      end
    end
  end

  assign mem_op_o    = pend_store_q ? OP_WRITE : OP_READ;
  assign mem_size_o  = pend_size_q;
  assign mem_addr_o  = pend_addr_q;
  assign mem_wdata_o = pend_data_q;
  assign mem_wmask_o = pend_store_q ? pend_mask_q : '0;

  assign outst_o.store = pend_store_q;
  assign outst_o.multi = !pend_store_q && (pend_size_q > SZ_16);
  assign outst_o.chunk = pend_addr_q[5:4];
  assign outst_o.uses  = pend_store_q ? '0 : pend_uses_q;
  assign outst_o.addr  = {pend_addr_q[31:6], 6'd0};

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
  assign ret_valid_o     = c_go && !is_store;
  assign ret_o.slot      = c_q.slot;
  assign ret_o.kind      = c_q.kind;
  assign ret_o.remote    = c_q.remote;
  assign ret_o.phantom   = c_q.phantom;
  assign ret_o.offset    = c_q.remote ? c_q.addr[5:0] : {1'b0, c_q.addr[4:0]};
  assign ret_o.vreg      = c_q.vreg;
  assign ret_o.pos       = c_q.pos;
  assign ret_o.group     = c_q.group;
  assign ret_o.be        = c_q.be;

  assign issued_o        = c_go && c_end;
  assign issued_slot_o   = c_q.slot;
  assign sent_o          = send;
  assign sent_slot_o     = pend_slot_q;
  assign consumed_o      = c_go && (c_q.kind == IT_ELEM);
  assign consumed_slot_o = c_q.slot;
  assign busy_o          = c_valid_q || pend_valid_q;

endmodule
