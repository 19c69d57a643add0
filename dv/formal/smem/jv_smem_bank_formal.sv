// ============================================================================
// jv_smem_bank_formal.sv : Shared-memory bank proof harness
// ============================================================================

module jv_smem_bank_formal
  import jv_pkg::*;
  import jv_smem_pkg::*;
#(
    parameter int unsigned NODE         = 5,
    // Progress runs: credits come back at once, the sender does not pause
    // inside a packet and the configuration holds still
    parameter bit          PROMPT       = 1'b0,
    // Check the bounded set (tracked request) instead of the inductive set
    parameter bit          BOUNDED      = 1'b0,
    parameter int unsigned IDLE_BOUND   = 8,
    parameter int unsigned EGRESS_BOUND = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus, constrained by the assumptions below
    input logic            req_valid,
    input logic            req_vc,
    input req_pl_t         req_payload,
    input bank_cfg_t       cfg,
    input logic [N_VC-1:0] down_pop
);

  localparam int unsigned CREDIT_W  = $clog2(VC_DEPTH + 1);
  localparam int unsigned COUNT_W   = 6;
  localparam int unsigned WAIT_W    = 5;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);

  localparam dest_t BANK_DEST = '{node: NODE_W'(NODE), ep: EP_BANK};

  // One set of assertions per run
  localparam bit SKIP_INDUCTIVE = BOUNDED || PROMPT;
  localparam bit SKIP_BOUNDED   = !BOUNDED || PROMPT;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // ==========================================================================
  // Bank
  // ==========================================================================
  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) req_link ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) rsp_link ();
  jv_bank_ctrl_if ctrl ();

  jv_smem_bank u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .node_i (NODE_W'(NODE)),
      .req_in (req_link),
      .rsp_out(rsp_link),
      .ctrl   (ctrl)
  );

  assign ctrl.cfg = cfg;

  // ==========================================================================
  // Request sender
  // ==========================================================================
  // Credits and packet state per VC. The data flit count follows from the
  // head's opcode and size, as on the real link. The stop delivers bank
  // requests on VC 0 only, so the sender is held to it.
  req_head_t                         head;
  logic      [2:0]                   head_flits;
  logic      [N_VC-1:0][CREDIT_W-1:0] up_count_q;
  logic      [N_VC-1:0]              up_open_q;
  logic      [N_VC-1:0][2:0]         up_left_q;
  logic      [N_VC-1:0]              up_credit;
  logic                              head_in;

  assign head       = req_head_t'(req_payload.data);
  assign head_flits = req_data_flits(head.op, head.size);
  assign head_in    = req_valid && !up_open_q[req_vc];
  assign up_credit  = req_link.credit;

  assign req_link.valid   = req_valid;
  assign req_link.vc      = req_vc;
  assign req_link.head    = head_in;
  assign req_link.tail    = head_in ? (head_flits == '0) : (up_left_q[req_vc] == 3'd1);
  assign req_link.dst     = BANK_DEST;
  assign req_link.payload = req_payload;

  for (genvar v = 0; v < N_VC; v++) begin : g_up
    logic hit;

    assign hit = req_valid && (req_vc == 1'(v));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        up_count_q[v] <= CREDIT_W'(VC_DEPTH);
        up_open_q[v]  <= 1'b0;
        up_left_q[v]  <= '0;
      end else begin
        up_count_q[v] <= up_count_q[v] - CREDIT_W'(hit) + CREDIT_W'(up_credit[v]);
        if (hit && !up_open_q[v]) begin
          up_open_q[v] <= (head_flits != '0);
          up_left_q[v] <= head_flits;
        end else if (hit) begin
          up_left_q[v] <= up_left_q[v] - 1'b1;
          up_open_q[v] <= (up_left_q[v] != 3'd1);
        end
      end
    end

    // Credits never come back beyond the receiver's buffer
    a_req_credit_bound :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                     || ((CREDIT_W + 1)'(up_count_q[v]) + (CREDIT_W + 1)'(up_credit[v])
                         <= (CREDIT_W + 1)'(VC_DEPTH)));

    if (PROMPT) begin : g_eager
      always_comb begin
        if (rst_ni && up_open_q[v] && (up_count_q[v] != '0)) begin
          assume (req_valid && (req_vc == 1'(v)));
        end
      end
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!req_valid);
    end
    if (rst_ni && req_valid) begin
      assume ((up_count_q[req_vc] != '0) || up_credit[req_vc]);
      assume (req_vc == 1'b0);
    end
  end

  // ==========================================================================
  // Response receiver
  // ==========================================================================
  // A slot is freed at will, or at once on progress runs, and its credit
  // returns in the next cycle.
  logic     [N_VC-1:0][CREDIT_W-1:0] down_occ_q;
  logic     [N_VC-1:0]               down_credit_q;
  logic     [N_VC-1:0]               arrive;
  rsp_pl_t                           rsp_payload;

  assign rsp_payload     = rsp_pl_t'(rsp_link.payload);
  assign rsp_link.credit = down_credit_q;

  for (genvar v = 0; v < N_VC; v++) begin : g_down
    assign arrive[v] = rsp_link.valid && (rsp_link.vc == 1'(v));

    always_comb begin
      if (down_pop[v]) begin
        assume ((down_occ_q[v] != '0) || arrive[v]);
      end
      if (PROMPT && ((down_occ_q[v] != '0) || arrive[v])) begin
        assume (down_pop[v]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        down_occ_q[v]    <= '0;
        down_credit_q[v] <= 1'b0;
      end else begin
        down_occ_q[v]    <= down_occ_q[v] + CREDIT_W'(arrive[v]) - CREDIT_W'(down_pop[v]);
        down_credit_q[v] <= down_pop[v];
      end
    end

    // Response credits: held, buffered downstream and on the way back
    a_rsp_credit_bound :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || (u_bank.u_egress.credit_q[v] <= CREDIT_W'(VC_DEPTH)));

    a_rsp_credit_conserved :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                     || ((CREDIT_W + 1)'(u_bank.u_egress.credit_q[v]) + (CREDIT_W + 1)'(down_occ_q[v])
                         + (CREDIT_W + 1)'(down_credit_q[v]) == (CREDIT_W + 1)'(VC_DEPTH)));

    a_rsp_no_underflow :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !arrive[v] || (u_bank.u_egress.credit_q[v] != '0));

    a_rsp_no_overflow :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !arrive[v] || (down_occ_q[v] < CREDIT_W'(VC_DEPTH)));
  end

  if (PROMPT) begin : g_still_cfg
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assume (cfg == $past(cfg));
      end
    end
  end

  // ==========================================================================
  // Request and response counts
  // ==========================================================================
  logic              rsp_tail;
  logic [COUNT_W-1:0] taken_q;
  logic [COUNT_W-1:0] issued_q;
  logic [COUNT_W-1:0] answered_q;
  logic [COUNT_W-1:0] heads_q;

  assign rsp_tail = rsp_link.valid && rsp_link.tail;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      heads_q    <= '0;
      taken_q    <= '0;
      issued_q   <= '0;
      answered_q <= '0;
    end else begin
      heads_q    <= heads_q + COUNT_W'(head_in);
      taken_q    <= taken_q + COUNT_W'(u_bank.u_ingress.head_take);
      issued_q   <= issued_q + COUNT_W'(u_bank.issue);
      answered_q <= answered_q + COUNT_W'(rsp_tail);
    end
  end

  // No response without a request
  a_rsp_has_request :
  assert property (@(posedge clk_i) !rst_ni || SKIP_BOUNDED || !rsp_tail || (heads_q != answered_q));

  // Taken requests wait in the header queue or have issued
  a_taken_queued :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                   || (taken_q - issued_q == COUNT_W'(u_bank.u_ingress.u_hdr_q.count_o)));

  // Issued requests sit in stage A, stage R or the response queue
  a_issued_answered :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                   || (issued_q - answered_q
                       == COUNT_W'(u_bank.a_valid_q) + COUNT_W'(u_bank.r_valid_q)
                          + COUNT_W'(u_bank.u_egress.u_rsp_q.count_o)));

  // ==========================================================================
  // Tracked request
  // ==========================================================================
  // One request is named by an arbitrary source and tag that no other
  // request uses. It issues once and gets exactly one response, an error if
  // its partition did not own the bank.
  logic [NODE_W-1:0] star_node_q;
  logic [TAG_W-1:0]  star_tag_q;

  always_ff @(posedge clk_i) begin
    star_node_q <= star_node_q;
    star_tag_q  <= star_tag_q;
  end

  logic       star_head;
  logic       star_issue;
  logic       star_rsp;
  logic       star_sent_q;
  logic       star_issued_q;
  logic       star_answered_q;
  logic       star_bad_q;
  logic [2:0] star_bad_shift_q;
  logic       star_idle_q;
  logic [WAIT_W-1:0] star_wait_q;
  logic       star_bad;
  logic       bank_idle;

  assign star_head  = head_in && (head.src.node == star_node_q) && (head.tag == star_tag_q);
  assign star_issue = u_bank.issue && (u_bank.cand.src.node == star_node_q)
                    && (u_bank.cand.tag == star_tag_q);
  assign star_rsp   = rsp_link.valid && (rsp_link.dst.node == star_node_q)
                    && (rsp_payload.tag == star_tag_q);

  // Foreign partition, as decided against the owner applied at arrival
  assign star_bad   = !u_bank.cand.owned;

  assign bank_idle  = (heads_q == answered_q) && !u_bank.u_ingress.buf_valid
                    && !u_bank.u_ingress.lock_q;

  always_comb begin
    if (star_head) begin
      assume (!star_sent_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      star_sent_q      <= 1'b0;
      star_issued_q    <= 1'b0;
      star_answered_q  <= 1'b0;
      star_bad_q       <= 1'b0;
      star_bad_shift_q <= '0;
      star_idle_q      <= 1'b0;
      star_wait_q      <= '0;
    end else begin
      star_bad_shift_q <= {star_bad_shift_q[1:0], star_issue && star_bad};
      if (star_head) begin
        star_sent_q <= 1'b1;
        star_idle_q <= bank_idle;
      end
      if (star_issue) begin
        star_issued_q <= 1'b1;
        star_bad_q    <= star_bad;
      end
      if (star_rsp && rsp_link.tail) begin
        star_answered_q <= 1'b1;
      end
      if ((star_sent_q || star_head) && !star_answered_q && !(star_rsp && rsp_link.tail)) begin
        star_wait_q <= (star_wait_q == '1) ? star_wait_q : star_wait_q + 1'b1;
      end
    end
  end

  a_star_issue_once :
  assert property (@(posedge clk_i) !rst_ni || SKIP_BOUNDED || !star_issue || ((star_sent_q || star_head) && !star_issued_q));

  a_star_one_rsp :
  assert property (@(posedge clk_i) !rst_ni || SKIP_BOUNDED || !star_rsp || (star_issued_q && !star_answered_q));

  a_star_error :
  assert property (@(posedge clk_i) !rst_ni || SKIP_BOUNDED || !star_rsp || !star_bad_q
                   || (rsp_payload.status == ST_ERR));

  // A foreign request writes nothing: no full write at issue, no write-back
  // from stage X three cycles later
  a_star_no_write :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !(star_issue && star_bad)
                   || !(u_bank.u_array.en_i && u_bank.u_array.we_i));

  a_star_no_writeback :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !star_bad_shift_q[2] || !u_bank.x_wb);

  // ==========================================================================
  // Tracked word
  // ==========================================================================
  // A read-modify-write or whole-word write of the word owns it from issue
  // until its write leaves stage X. No other access to the word may fall in
  // between.
  logic [BANK_ROW_W-1:0] word_q;
  logic                  rmw_open_q;
  logic                  word_access;
  logic                  word_writeback;

  always_ff @(posedge clk_i) begin
    word_q <= word_q;
  end

  assign word_access    = u_bank.u_array.en_i && (u_bank.u_array.row_i == word_q);
  assign word_writeback = word_access && u_bank.u_array.we_i && u_bank.x_wb;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rmw_open_q <= 1'b0;
    end else if (u_bank.issue && u_bank.c_wb && (u_bank.cand.row == word_q)) begin
      rmw_open_q <= 1'b1;
    end else if (word_writeback) begin
      rmw_open_q <= 1'b0;
    end
  end

  a_rmw_read_first :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !rmw_open_q || !word_access || word_writeback);

  // Partial writes and AMOs of an owned word take the read-modify-write path
  a_rmw_kind :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !u_bank.issue || u_bank.c_err || u_bank.c_rmw
                   || !(is_amo(u_bank.cand.op)
                        || ((u_bank.cand.op == OP_WRITE) && !u_bank.wdata_whole)));

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  // Relations between the harness trackers and the bank's pipeline that make
  // the inductive set inductive. Each one is checked, never assumed.
  logic [N_VC-1:0][CREDIT_W-1:0] in_buffered;

  assign in_buffered[0] = u_bank.u_ingress.u_buf.count_o;
  assign in_buffered[1] = '0;

  for (genvar v = 0; v < N_VC; v++) begin : g_helper_vc
    a_req_credit_conserved :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                     || ((CREDIT_W + 2)'(up_count_q[v]) + (CREDIT_W + 2)'(in_buffered[v])
                         + (CREDIT_W + 2)'(up_credit[v]) == (CREDIT_W + 2)'(VC_DEPTH)));
  end

  a_in_buffer_pointers :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                   || (u_bank.u_ingress.u_buf.wr_ptr_q
                       == u_bank.u_ingress.u_buf.rd_ptr_q + 2'(in_buffered[0])));

  // Queue counts within depth, write pointer ahead of the read pointer
  a_hdr_queue :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                   || ((u_bank.u_ingress.u_hdr_q.count_o <= 5'(HDR_DEPTH))
                       && (u_bank.u_ingress.u_hdr_q.wr_ptr_q
                           == u_bank.u_ingress.u_hdr_q.rd_ptr_q + 4'(u_bank.u_ingress.u_hdr_q.count_o))));

  a_rsp_queue :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                   || ((u_bank.u_egress.u_rsp_q.count_o <= 3'(RSP_DEPTH))
                       && (u_bank.u_egress.u_rsp_q.wr_ptr_q
                           == u_bank.u_egress.u_rsp_q.rd_ptr_q + 2'(u_bank.u_egress.u_rsp_q.count_o))));

  // A write of the tracked word is open exactly while it is in stage A, R or
  // X, and only one of them holds it
  logic [2:0] rmw_stage;

  assign rmw_stage = {u_bank.x_wb && (u_bank.x_q.row == word_q),
                      u_bank.r_valid_q && u_bank.r_q.wb && (u_bank.r_q.row == word_q),
                      u_bank.a_valid_q && u_bank.a_q.wb && (u_bank.a_q.row == word_q)};

  a_rmw_open_stage :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || (rmw_open_q == (rmw_stage != '0)));

  a_rmw_one_stage :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || ($countones(rmw_stage) <= 1));

  // A foreign request moves through A and R without the write flag and
  // leaves R with an error response
  a_star_bad_a :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !star_bad_shift_q[0]
                   || (u_bank.a_valid_q && u_bank.a_q.err && !u_bank.a_q.wb));

  a_star_bad_r :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !star_bad_shift_q[1]
                   || (u_bank.r_valid_q && u_bank.r_q.err && !u_bank.r_q.wb
                       && (u_bank.r_rsp.status == ST_ERR)));

  // A wide response being sent is at the head of the response queue
  a_egress_busy :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !u_bank.u_egress.busy_q
                   || u_bank.u_egress.q_valid);

  a_rsp_used :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                   || ((u_bank.rsp_used_q == RSP_CNT_W'(issued_q - answered_q))
                       && (u_bank.rsp_used_q <= RSP_CNT_W'(RSP_DEPTH))));

  // ==========================================================================
  // Progress
  // ==========================================================================
  // With credits returned at once, a response flit never waits long, and a
  // request that finds the bank idle is answered within IDLE_BOUND cycles.
  logic [WAIT_W-1:0] egress_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      egress_wait_q <= '0;
    end else if (u_bank.u_egress.cur_valid && !u_bank.u_egress.send) begin
      egress_wait_q <= egress_wait_q + 1'b1;
    end else begin
      egress_wait_q <= '0;
    end
  end

  if (PROMPT) begin : g_progress
    a_egress_progress :
    assert property (@(posedge clk_i) !rst_ni || (egress_wait_q < WAIT_W'(EGRESS_BOUND)));

    a_idle_answer :
    assert property (@(posedge clk_i) !rst_ni || !star_idle_q || star_answered_q
                     || (star_wait_q < WAIT_W'(IDLE_BOUND)));
  end

endmodule
