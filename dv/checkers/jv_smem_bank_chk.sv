// ============================================================================
// jv_smem_bank_chk.sv : Bound assertions for jv_smem_bank
// ============================================================================

module jv_smem_bank_chk
  import jv_pkg::*;
  import jv_smem_pkg::*;
#(
    // Set when a test sends requests of a foreign partition on purpose. The
    // plusarg +jv_smem_allow_owner_err does the same at run time.
    parameter bit          ALLOW_OWN_ERR = 1'b0,
    localparam int unsigned HDR_CNT_W    = $clog2(HDR_DEPTH + 1),
    localparam int unsigned WDATA_CNT_W  = $clog2(WDATA_DEPTH + 1),
    localparam int unsigned RSP_CNT_W    = $clog2(RSP_DEPTH + 1),
    localparam int unsigned VC_CNT_W     = $clog2(VC_DEPTH + 1),
    localparam int unsigned CRD_W        = $clog2(VC_DEPTH + 1)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [NODE_W-1:0]           node,

    // Request link
    input logic                        req_valid,
    input logic                        req_vc,
    input logic                        req_head,
    input logic                        req_tail,
    input dest_t                       req_dst,
    input req_pl_t                     req_payload,
    input logic [N_VC-1:0]             req_credit,

    // Response link
    input logic                        rsp_valid,
    input logic                        rsp_vc,
    input logic                        rsp_head,
    input logic                        rsp_tail,
    input dest_t                       rsp_dst,
    input rsp_pl_t                     rsp_payload,
    input logic [N_VC-1:0]             rsp_credit,

    // Configuration
    input bank_cfg_t                   ctrl_cfg,
    input epoch_t                      ack_epoch,
    input bank_cfg_t                   cfg_q,
    input logic                        cfg_pending,
    input logic                        cfg_apply,

    // Internal state
    input logic [VC_CNT_W-1:0]         buf_count,
    input logic [HDR_CNT_W-1:0]        hdr_count,
    input logic [WDATA_CNT_W-1:0]      wdata_count,
    input logic [WDATA_CNT_W-1:0]      wdata_avail,
    input logic                        a_data,
    input logic                        r_data,
    input logic                        x_data,
    input logic [RSP_CNT_W-1:0]        rsp_count,
    input logic [RSP_CNT_W-1:0]        rsp_used,
    input logic [N_VC-1:0][CRD_W-1:0]  rsp_credits,
    input logic                        a_valid,
    input logic                        r_valid,
    input logic                        x_valid,
    input logic                        w_valid,
    input logic                        issue,
    input hdr_t                        cand,
    input logic                        c_rmw,
    input logic                        c_wb,
    input logic                        c_data,
    input logic                        own_ok,
    input logic                        arrive_owned,
    input logic                        sram_en,
    input logic                        sram_we,
    input logic [BANK_ROW_W-1:0]       sram_row,
    input logic                        wb_valid,
    input logic                        a_wb,
    input logic [BANK_ROW_W-1:0]       a_row,
    input logic                        r_wb,
    input logic [BANK_ROW_W-1:0]       r_row,
    input logic                        egress_valid,
    input logic                        egress_vc,
    input logic                        wdata_whole
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  bit allow_own_err;

  initial begin
    allow_own_err = ALLOW_OWN_ERR || $test$plusargs("jv_smem_allow_owner_err");
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_quiet: assert property (@(posedge clk_i) !rst_ni |-> !rsp_valid)
    else $error("smem: response during reset");

  // The bank does not mask the link with reset, so senders must be quiet
  // once their own reset has been applied. The credit register clears on the
  // first reset edge.
  logic [1:0] reset_edges_q;

  // Counted from time zero, before the first reset edge, so a plain always
  // block carries the initial value
  initial reset_edges_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      reset_edges_q <= '0;
    end else if (reset_edges_q != 2'd3) begin
      reset_edges_q <= reset_edges_q + 2'd1;
    end
  end

  a_reset_no_flit: assert property (@(posedge clk_i) disable iff (1'b0)
    !rst_ni && (reset_edges_q >= 2'd2) |-> !req_valid
  ) else $error("smem: request flit after the first reset cycle");

  a_reset_no_credit: assert property (@(posedge clk_i) disable iff (1'b0)
    !rst_ni && (reset_edges_q >= 2'd1) |-> (req_credit == '0)
  ) else $error("smem: credit after the first reset cycle");


  // ==========================================================================
  // Queue occupancy
  // ==========================================================================
  a_buf_bound: assert property (buf_count <= VC_CNT_W'(VC_DEPTH));
  a_hdr_bound: assert property (hdr_count <= HDR_CNT_W'(HDR_DEPTH));
  a_wdata_bound: assert property (wdata_count <= WDATA_CNT_W'(WDATA_DEPTH));

  // Write data entries are either waiting for issue or owned by stage A, R
  // or X
  a_wdata_split: assert property (
    wdata_count == wdata_avail + WDATA_CNT_W'(a_valid && a_data) + WDATA_CNT_W'(r_valid && r_data)
                   + WDATA_CNT_W'(x_valid && x_data)
  ) else $error("smem: write data count %0d, waiting %0d", wdata_count, wdata_avail);
  a_rsp_bound: assert property (rsp_used <= RSP_CNT_W'(RSP_DEPTH));

  // Every reserved response slot is in stage A, stage R or the queue
  a_rsp_slots: assert property (
    rsp_used == RSP_CNT_W'(a_valid) + RSP_CNT_W'(r_valid) + rsp_count
  ) else $error("smem: response slot count %0d, queue %0d", rsp_used, rsp_count);

  // ==========================================================================
  // Credits
  // ==========================================================================
  // Flits held against the sender's credits on each request VC
  logic [N_VC-1:0][VC_CNT_W:0] req_held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_held_q <= '0;
    end else begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        req_held_q[v] <= req_held_q[v]
                         + (VC_CNT_W + 1)'(req_valid && (req_vc == VC_W'(v)))
                         - (VC_CNT_W + 1)'(req_credit[v]);
      end
    end
  end

  for (genvar v = 0; v < N_VC; v++) begin : g_credit
    a_req_in_credit: assert property (
      req_held_q[v] <= (VC_CNT_W + 1)'(VC_DEPTH)
    ) else $error("smem: request VC %0d holds %0d flits", v, req_held_q[v]);

    a_req_credit_owed: assert property (
      req_credit[v] |-> req_held_q[v] != '0
    ) else $error("smem: credit returned on VC %0d for no flit", v);

    a_rsp_credit_bound: assert property (rsp_credits[v] <= CRD_W'(VC_DEPTH));

    a_rsp_credit_return: assert property (
      rsp_credit[v] |-> (rsp_credits[v] < CRD_W'(VC_DEPTH))
                        || (rsp_valid && (rsp_vc == VC_W'(v)))
    ) else $error("smem: response credit on VC %0d beyond its buffer", v);
  end

  a_rsp_needs_credit: assert property (
    rsp_valid |-> rsp_credits[rsp_vc] != '0
  ) else $error("smem: response flit without credit");

  // ==========================================================================
  // Request framing
  // ==========================================================================
  logic [N_VC-1:0]      in_pkt_q;
  logic [N_VC-1:0][2:0] in_left_q;
  req_head_t            req_hd;
  logic [2:0]           req_nflits;

  assign req_hd     = req_head_t'(req_payload.data);
  assign req_nflits = req_data_flits(req_hd.op, req_hd.size);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_pkt_q  <= '0;
      in_left_q <= '0;
    end else if (req_valid) begin
      if (!in_pkt_q[req_vc]) begin
        in_pkt_q[req_vc]  <= (req_nflits != '0);
        in_left_q[req_vc] <= req_nflits;
      end else begin
        in_left_q[req_vc] <= in_left_q[req_vc] - 1'b1;
        if (in_left_q[req_vc] == 3'd1) begin
          in_pkt_q[req_vc] <= 1'b0;
        end
      end
    end
  end

  a_req_head_flag: assert property (
    req_valid |-> req_head == !in_pkt_q[req_vc]
  ) else $error("smem: request head flag out of place");

  a_req_tail_flag: assert property (
    req_valid |-> req_tail == (in_pkt_q[req_vc] ? (in_left_q[req_vc] == 3'd1) : (req_nflits == '0))
  ) else $error("smem: request tail flag out of place");

  req_head_t arrive_head;

  assign arrive_head = req_head_t'(req_payload.data);

  a_owned_at_arrival: assert property (
    req_valid && !in_pkt_q[req_vc] |->
        arrive_owned == (cfg_q.owned && (arrive_head.part == cfg_q.owner))
  ) else $error("smem: ownership of an arriving head not taken from the applied owner");

  // The bank builds a flit buffer on VC 0 only
  a_req_vc: assert property (
    req_valid |-> req_vc == 1'b0
  ) else $error("smem: request flit on VC 1");

  a_req_dest: assert property (
    req_valid && !in_pkt_q[req_vc] |-> (req_dst.node == node) && (req_dst.ep == EP_BANK)
  ) else $error("smem: request for another endpoint");

  // ==========================================================================
  // Response framing and tags
  // ==========================================================================
  // Responses leave in issue order. A wide response is four beats with no
  // other flit between them, all on one VC.
  typedef struct packed {
    dest_t            dst;
    logic [TAG_W-1:0] tag;
    logic             wide;
    logic             err;
  } expect_t;

  expect_t     expect_q[$];
  logic        out_pkt_q;
  logic        out_vc_q;
  logic [1:0]  out_beat_q;
  expect_t     front;
  logic        issue_err;

  // Malformed or foreign requests are answered with one error flit
  assign issue_err = !cand.owned || (cand.op > OP_AMOMAXU)
                  || (((cand.op == OP_READ) || (cand.op == OP_WRITE)) ? (cand.size > SZ_64)
                      : ((cand.size != SZ_4) && (cand.size != SZ_8)));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_q.delete();
      out_pkt_q  <= 1'b0;
      out_vc_q   <= 1'b0;
      out_beat_q <= '0;
    end else begin
      if (rsp_valid) begin
        if (expect_q.size() == 0) begin
          $error("smem: response with no request outstanding");
        end else begin
          front = expect_q[0];
          if (rsp_dst != front.dst || rsp_payload.tag != front.tag) begin
            $error("smem: response to %0d tag %0d, expected %0d tag %0d", rsp_dst.node,
                   rsp_payload.tag, front.dst.node, front.tag);
          end
          if (rsp_tail != (!front.wide || rsp_payload.beat == 2'd3)) begin
            $error("smem: response tail flag out of place");
          end
          if (rsp_tail) begin
            void'(expect_q.pop_front());
          end
        end
        out_pkt_q  <= !rsp_tail;
        out_vc_q   <= rsp_vc;
        out_beat_q <= rsp_payload.beat;
      end
      if (issue) begin
        expect_q.push_back('{dst: cand.src, tag: cand.tag,
                             wide: !issue_err && (cand.op == OP_READ) && (cand.size > SZ_16),
                             err: issue_err});
      end
    end
  end

  // A malformed or foreign request is answered with an error
  logic front_err;

  always_comb begin
    front_err = (expect_q.size() != 0) && expect_q[0].err;
  end

  a_rsp_error: assert property (
    rsp_valid && front_err |-> rsp_payload.status == ST_ERR
  ) else $error("smem: malformed or foreign request answered without an error");

  // One response per request: issued minus answered equals the slots held
  logic [7:0] issued_q;
  logic [7:0] answered_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q   <= '0;
      answered_q <= '0;
    end else begin
      issued_q   <= issued_q + 8'(issue);
      answered_q <= answered_q + 8'(rsp_valid && rsp_tail);
    end
  end

  a_rsp_per_request: assert property (
    issued_q - answered_q == 8'(rsp_used)
  ) else $error("smem: %0d requests issued, %0d answered, %0d slots held", issued_q, answered_q,
                rsp_used);

  // A response with a credit on its VC leaves at once
  a_rsp_no_stall: assert property (
    egress_valid && (rsp_credits[egress_vc] != '0) |-> rsp_valid
  ) else $error("smem: response held with a credit available");

  a_rsp_head_flag: assert property (
    rsp_valid |-> rsp_head == !out_pkt_q
  ) else $error("smem: response head flag out of place");

  a_rsp_same_vc: assert property (
    rsp_valid && out_pkt_q |-> (rsp_vc == out_vc_q) && (rsp_payload.beat == out_beat_q + 1'b1)
  ) else $error("smem: wide response split across VCs or beats out of order");

  a_rsp_first_beat: assert property (
    rsp_valid && !out_pkt_q |-> rsp_payload.beat == '0
  ) else $error("smem: response starts at beat %0d", rsp_payload.beat);

  // ==========================================================================
  // Read-modify-write hazard
  // ==========================================================================
  // Rows of read-modify-writes and whole-word writes issued and not yet
  // written back, kept apart from the bank's own stage registers
  logic [BANK_ROW_W-1:0] rmw_row_q[$];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rmw_row_q.delete();
    end else begin
      if (wb_valid) begin
        if (rmw_row_q.size() == 0 || rmw_row_q[0] != sram_row || !sram_we) begin
          $error("smem: write-back without a matching write");
        end else begin
          void'(rmw_row_q.pop_front());
        end
      end
      if (issue && c_wb) begin
        rmw_row_q.push_back(cand.row);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && sram_en) begin
      foreach (rmw_row_q[i]) begin
        if (rmw_row_q[i] == sram_row && !wb_valid) begin
          $error("smem: access to row %0d with an older write in flight", sram_row);
        end
      end
    end
  end

  a_rmw_depth: assert property (rmw_row_q.size() <= 3);

  // No SRAM access to a word between the read and the write-back of its
  // read-modify-write
  a_rmw_word_held: assert property (
    sram_en && !wb_valid |->
        !(a_valid && a_wb && (a_row == sram_row)) && !(r_valid && r_wb && (r_row == sram_row))
  ) else $error("smem: access to row %0d between the issue and the write of a write", sram_row);

  // ==========================================================================
  // Ownership and configuration
  // ==========================================================================
  a_owner: assert property (
    issue && !own_ok |-> allow_own_err
  ) else $error("smem: request from node %0d tag %0d refused at bank owned by %0d (owned %0b)",
                cand.src.node, cand.tag, cfg_q.owner, cfg_q.owned);

  a_no_issue_pending: assert property (issue |-> !cfg_pending);

  // A foreign request writes nothing, neither at issue nor at write-back
  a_owner_no_write: assert property (issue && !own_ok |-> !(sram_en && sram_we))
    else $error("smem: foreign request wrote the SRAM at issue");

  a_owner_no_writeback: assert property (issue && !own_ok |-> ##3 !wb_valid)
    else $error("smem: foreign request wrote the SRAM at write-back");

  // A configuration is applied only with stages A, R, X and W empty
  a_cfg_point: assert property (cfg_apply |-> !a_valid && !r_valid && !x_valid && !w_valid)
    else $error("smem: configuration applied with a request in flight");

  a_ack_applied: assert property (##1 ack_epoch == $past(cfg_q.epoch))
    else $error("smem: ack_epoch differs from the applied epoch");

  a_cfg_applied: assert property (
    $changed(ctrl_cfg.epoch) ##0 ctrl_cfg.epoch != ack_epoch |-> ##[1:16] ack_epoch == ctrl_cfg.epoch
        || $changed(ctrl_cfg.epoch)
  ) else $error("smem: configuration not applied within 16 cycles");

  a_data_ready: assert property (issue && c_data |-> wdata_avail != '0);

  // Every owned partial write and AMO takes the read-modify-write path
  a_rmw_kind: assert property (
    issue && !issue_err && (is_amo(cand.op) || ((cand.op == OP_WRITE) && !wdata_whole)) |-> c_rmw
  ) else $error("smem: partial write or AMO issued without read-modify-write");

endmodule

bind jv_smem_bank jv_smem_bank_chk u_smem_bank_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .node       (node_i),
    .req_valid  (req_in.valid),
    .req_vc     (req_in.vc),
    .req_head   (req_in.head),
    .req_tail   (req_in.tail),
    .req_dst    (req_in.dst),
    .req_payload(jv_pkg::req_pl_t'(req_in.payload)),
    .req_credit (req_in.credit),
    .rsp_valid  (rsp_out.valid),
    .rsp_vc     (rsp_out.vc),
    .rsp_head   (rsp_out.head),
    .rsp_tail   (rsp_out.tail),
    .rsp_dst    (rsp_out.dst),
    .rsp_payload(rsp_payload),
    .rsp_credit (rsp_out.credit),
    .ctrl_cfg   (ctrl.cfg),
    .ack_epoch  (ctrl.ack_epoch),
    .cfg_q      (cfg_q),
    .cfg_pending(cfg_pending),
    .cfg_apply  (cfg_apply),
    .buf_count  (u_ingress.u_buf.count_o),
    .hdr_count  (u_ingress.u_hdr_q.count_o),
    .wdata_count(u_ingress.wdata_cnt_q),
    .wdata_avail(u_ingress.wdata_avail_q),
    .a_data     (a_q.data),
    .r_data     (r_q.data),
    .x_data     (x_q.data),
    .rsp_count  (u_egress.u_rsp_q.count_o),
    .rsp_used   (rsp_used_q),
    .rsp_credits(u_egress.credit_q),
    .a_valid    (a_valid_q),
    .r_valid    (r_valid_q),
    .x_valid    (x_valid_q),
    .w_valid    (w_valid_q),
    .issue      (issue),
    .cand       (cand),
    .c_rmw      (c_rmw),
    .c_wb       (c_wb),
    .c_data     (c_data),
    .own_ok     (own_ok),
    .arrive_owned(u_ingress.in_flit.owned),
    .sram_en    (u_array.en_i),
    .sram_we    (u_array.we_i),
    .sram_row   (u_array.row_i),
    .wb_valid   (x_wb),
    .a_wb       (a_q.wb),
    .a_row      (a_q.row),
    .r_wb       (r_q.wb),
    .r_row      (r_q.row),
    .egress_valid(u_egress.cur_valid),
    .egress_vc  (u_egress.vc),
    .wdata_whole(wdata_whole)
);
