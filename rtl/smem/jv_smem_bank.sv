// ============================================================================
// jv_smem_bank.sv : Shared-memory bank with AMOs and LR/SC
// ============================================================================

module jv_smem_bank
  import jv_pkg::*;
  import jv_smem_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,

    // Node of this bank; read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NODE_W-1:0] node_i,
    /* verilator lint_on UNUSEDSIGNAL */

    jv_link_if.rx        req_in,
    jv_link_if.tx        rsp_out,
    jv_bank_ctrl_if.bank ctrl
);

  localparam int unsigned RSP_CNT_W   = $clog2(RSP_DEPTH + 1);
  localparam int unsigned RSP_OUT_W   = rsp_out.PAYLOAD_W;
  localparam int unsigned LANE_W      = XLEN;
  localparam int unsigned LANES       = WORD_W / LANE_W;
  localparam int unsigned LANE_SEL_W  = $clog2(LANES);

  // Operation of a request in the pipeline
  typedef struct packed {
    op_e                   op;
    size_e                 size;
    logic [BANK_ROW_W-1:0] row;
    logic [WORD_OFS_W-1:0] offset;
    dest_t                 dst;
    logic [TAG_W-1:0]      tag;
    logic                  err;
    logic                  wb;
    logic                  wide;
    logic                  sc_pass;
    logic                  data;
  } pipe_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // A new configuration waits until stages A, R, X and W are empty, with
  // issue held. Ownership is decided as each head arrives on the link, so
  // requests still queued at the change complete under the old owner.
  bank_cfg_t cfg_in_q;
  bank_cfg_t cfg_q;
  logic      sampled_q;
  logic      applied_q;
  epoch_t    ack_q;
  logic      cfg_pending;
  logic      cfg_apply;
  logic      owner_change;
  logic      pipe_empty;

  localparam bank_cfg_t CFG_RESET = '{owned: 1'b1, owner: '0, epoch: '0};

  assign cfg_pending  = !sampled_q || !applied_q || (cfg_in_q.epoch != cfg_q.epoch);
  assign cfg_apply    = sampled_q && cfg_pending && pipe_empty;
  assign owner_change = cfg_apply
                        && ((cfg_in_q.owned != cfg_q.owned) || (cfg_in_q.owner != cfg_q.owner));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_in_q  <= CFG_RESET;
      cfg_q     <= CFG_RESET;
      sampled_q <= 1'b0;
      applied_q <= 1'b0;
      ack_q     <= '0;
    end else begin
      cfg_in_q  <= ctrl.cfg;
      sampled_q <= 1'b1;
      if (cfg_apply) begin
        cfg_q     <= cfg_in_q;
        applied_q <= 1'b1;
      end
      ack_q <= cfg_q.epoch;
    end
  end

  assign ctrl.ack_epoch = ack_q;

  // ==========================================================================
  // Request input
  // ==========================================================================
  logic                   cand_valid;
  hdr_t                   cand;
  logic                   issue;
  logic                   wdata_valid;
  logic                   wdata_whole;
  logic                   wdata_issue;
  wdata_t                 wdata_exec;
  logic                   wdata_free;

  // The stop has steered the packet here by its destination and VC, and
  // framing follows from the head's opcode. The bound checker compares
  // these fields.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   unused_link;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_link = ^{req_in.vc, req_in.dst, req_in.head, req_in.tail};

  // The link valid is not masked with rst_ni, which would put reset on the
  // issue path. Every sender is reset with the bank, so no flit arrives
  // after the first reset cycle (bound checker).
  jv_smem_ingress u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (req_in.valid),
      .in_payload_i (req_pl_t'(req_in.payload)),
      .in_credit_o  (req_in.credit),
      .owned_i      (cfg_q.owned),
      .owner_i      (cfg_q.owner),
      .cand_valid_o (cand_valid),
      .cand_hdr_o   (cand),
      .issue_i      (issue),
      .wdata_valid_o(wdata_valid),
      .wdata_whole_o(wdata_whole),
      .wdata_issue_i(wdata_issue),
      .wdata_exec_o (wdata_exec),
      .wdata_free_i (wdata_free)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  // A request issues in stage I, the macros are accessed in stage A from
  // the access register, and the response leaves in stage R. Every write
  // forms its word in stage X and is performed in stage W.
  pipe_t                 a_q;
  logic                  a_valid_q;
  pipe_t                 r_q;
  logic                  r_valid_q;
  // Only the write-back fields are used in stage X
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_t                 x_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  x_valid_q;
  logic                  w_valid_q;
  logic [WORD_W-1:0]     x_word_q;
  logic                  x_wb;

  logic [RSP_CNT_W-1:0]  rsp_used_q;
  logic                  rsp_release;

  logic                  op_ok;
  logic                  size_ok;
  logic                  own_ok;
  logic                  c_err;
  logic                  c_data;
  logic                  c_read;
  logic                  c_write;
  logic                  c_full;
  logic                  c_amo;
  logic                  c_lr;
  logic                  c_sc;
  logic                  c_rmw;
  logic                  c_rd;
  logic                  c_wb;
  logic                  sc_hit;
  logic                  hazard;
  logic                  port_busy;
  logic                  rsp_space;
  pipe_t                 c_pipe;

  // Decode of the oldest request
  assign op_ok   = (cand.op <= OP_AMOMAXU);
  assign c_read  = (cand.op == OP_READ);
  assign c_write = (cand.op == OP_WRITE);
  assign c_lr    = (cand.op == OP_LR);
  assign c_sc    = (cand.op == OP_SC);
  assign c_amo   = is_amo(cand.op);
  assign size_ok = (c_read || c_write) ? (cand.size <= SZ_64)
                                       : ((cand.size == SZ_4) || (cand.size == SZ_8));
  assign own_ok  = cand.owned;
  assign c_err   = !(op_ok && size_ok && own_ok);
  assign c_data  = (req_data_flits(cand.op, cand.size) != '0);

  // Only a write of the whole word with every byte enabled skips the read
  assign c_full  = c_write && wdata_whole;
  assign c_rmw   = !c_err && ((c_write && !c_full) || c_amo || (c_sc && sc_hit));
  assign c_rd    = !c_err && (c_read || c_lr || c_rmw);
  assign c_wb    = c_rmw || (!c_err && c_full);

  // A younger request to a word waits while a write of it is in A or R. The
  // write takes the access register from stage X, so nothing issues beside
  // it.
  assign x_wb      = x_valid_q && x_q.wb;
  assign hazard    = (a_valid_q && a_q.wb && (a_q.row == cand.row))
                  || (r_valid_q && r_q.wb && (r_q.row == cand.row));
  assign port_busy = x_wb;
  assign rsp_space = (rsp_used_q < RSP_CNT_W'(RSP_DEPTH));

  assign issue = cand_valid && (!c_data || wdata_valid) && !hazard && !port_busy
              && rsp_space && !cfg_pending;
  assign wdata_issue = issue && c_data;

  assign c_pipe = '{
      op:      cand.op,
      size:    cand.size,
      row:     cand.row,
      offset:  cand.offset,
      dst:     cand.src,
      tag:     cand.tag,
      err:     c_err,
      wb:      c_wb,
      wide:    !c_err && c_read && (cand.size > SZ_16),
      sc_pass: c_sc && sc_hit,
      data:    c_data
  };

  // Response slots held from issue until the last flit leaves
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_used_q <= '0;
    end else begin
      rsp_used_q <= rsp_used_q + RSP_CNT_W'(issue) - RSP_CNT_W'(rsp_release);
    end
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================
  // Updated at issue, which is arrival order. An SC drops its own source's
  // reservation whether or not it succeeds.
  jv_smem_resv u_resv (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .query_src_i(cand.src.node),
      .query_row_i(cand.row),
      .query_hit_o(sc_hit),
      .set_i      (issue && !c_err && c_lr),
      .drop_src_i (issue && !c_err && c_sc),
      .src_i      (cand.src.node),
      .clear_row_i(issue && !c_err && (c_write || c_amo || (c_sc && sc_hit))),
      .row_i      (cand.row),
      .clear_all_i(owner_change)
  );

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [WORD_W-1:0] new_word;
  logic [WORD_W-1:0] rdata;

  jv_smem_array u_array (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (x_wb || (issue && c_rd)),
      .we_i   (x_wb),
      .row_i  (x_wb ? x_q.row : cand.row),
      .wdata_i(new_word),
      .rdata_o(rdata)
  );

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      x_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      a_valid_q <= issue;
      r_valid_q <= a_valid_q;
      x_valid_q <= r_valid_q;
      w_valid_q <= x_wb;
    end
  end

  // Read only while their valid bit is set, so loaded in every cycle
  always_ff @(posedge clk_i) begin
    a_q      <= c_pipe;
    r_q      <= a_q;
    x_q      <= r_q;
    x_word_q <= rdata;
  end

  // ==========================================================================
  // Stage R
  // ==========================================================================
  // The response is formed from the macro output without a register. This
  // saves the cycle that the access register costs, and the path ends at
  // the response queue or, through the stop, at the router input buffer.
  logic [FLIT_DATA_W-1:0] old_chunk;
  logic [FLIT_DATA_W-1:0] sc_data;
  logic [FLIT_DATA_W-1:0] narrow_data;
  rsp_t                   r_rsp;

  assign old_chunk = rdata[r_q.offset[WORD_OFS_W-1:CHUNK_LSB]*FLIT_DATA_W+:FLIT_DATA_W];
  assign sc_data   = r_q.sc_pass ? '0
                                 : (FLIT_DATA_W'(1) << {r_q.offset[CHUNK_LSB-1:0], 3'b000});

  always_comb begin
    if (r_q.err || (r_q.op == OP_WRITE)) begin
      narrow_data = '0;
    end else if (r_q.op == OP_SC) begin
      narrow_data = sc_data;
    end else begin
      narrow_data = old_chunk;
    end
  end

  assign r_rsp = '{
      dst:    r_q.dst,
      tag:    r_q.tag,
      status: r_q.err ? ST_ERR : ST_OK,
      wide:   r_q.wide,
      data:   r_q.wide ? rdata : WORD_W'(narrow_data)
  };

  // ==========================================================================
  // Stage X
  // ==========================================================================
  logic [LANE_SEL_W-1:0]  lane;
  logic                   word_op;
  logic [LANE_W-1:0]      mem_lane;
  logic [LANE_W-1:0]      opd_lane;
  logic [LANE_W-1:0]      amo_mem;
  logic [LANE_W-1:0]      amo_opd;
  logic [LANE_W-1:0]      amo_result;
  logic [WORD_W-1:0]      merge_data;
  logic [WORD_BYTES-1:0]  merge_mask;
  logic                   x_amo;

  assign lane     = x_q.offset[WORD_OFS_W-1:3];
  assign word_op  = (x_q.size == SZ_4);
  assign mem_lane = x_word_q[lane*LANE_W+:LANE_W];
  assign opd_lane = wdata_exec.data[lane*LANE_W+:LANE_W];
  assign amo_mem  = (word_op && x_q.offset[2]) ? {32'd0, mem_lane[63:32]} : mem_lane;
  assign amo_opd  = (word_op && x_q.offset[2]) ? {32'd0, opd_lane[63:32]} : opd_lane;
  assign x_amo    = is_amo(x_q.op);

  jv_amo_alu u_amo_alu (
      .op_i     (x_q.op),
      .word_i   (word_op),
      .mem_i    (amo_mem),
      .operand_i(amo_opd),
      .result_o (amo_result)
  );

  // Merge of new bytes into the old word. The AMO result is repeated over
  // every lane of its size, so the byte mask alone places it. A write of up
  // to 16 bytes keeps only the mask bits of its own chunk.
  always_comb begin
    if (x_amo) begin
      merge_data = word_op ? {(WORD_W / 32) {amo_result[31:0]}} : {LANES{amo_result}};
      merge_mask = size_mask(x_q.size, x_q.offset);
    end else if (x_q.op == OP_SC) begin
      merge_data = wdata_exec.data;
      merge_mask = size_mask(x_q.size, x_q.offset);
    end else begin
      merge_data = wdata_exec.data;
      merge_mask = wdata_exec.mask & size_mask((x_q.size > SZ_16) ? SZ_64 : SZ_16, x_q.offset);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      new_word[b*8+:8] = merge_mask[b] ? merge_data[b*8+:8] : x_word_q[b*8+:8];
    end
  end

  assign pipe_empty = !a_valid_q && !r_valid_q && !x_valid_q && !w_valid_q;
  assign wdata_free = x_valid_q && x_q.data;

  // ==========================================================================
  // Response output
  // ==========================================================================
  rsp_pl_t                      rsp_payload;

  jv_smem_egress u_egress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (r_valid_q),
      .push_rsp_i   (r_rsp),
      .release_o    (rsp_release),
      .out_valid_o  (rsp_out.valid),
      .out_vc_o     (rsp_out.vc),
      .out_head_o   (rsp_out.head),
      .out_tail_o   (rsp_out.tail),
      .out_dst_o    (rsp_out.dst),
      .out_payload_o(rsp_payload),
      .out_credit_i (rsp_out.credit)
  );

  // The link is built with PAYLOAD_W = RSP_PL_W; the cast only matters when
  // the bank is elaborated alone with the interface default.
  assign rsp_out.payload = RSP_OUT_W'(rsp_payload);

endmodule
