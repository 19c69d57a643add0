// ============================================================================
// jv_bw_bank_mon.sv : Bank queue and service times of each request
// ============================================================================

module jv_bw_bank_mon
  import jv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_i,

    // Request link
    input logic                req_valid,
    input logic                req_head,
    input logic [REQ_PL_W-1:0] req_payload,

    // Oldest request leaves the input queue
    input logic                issue,

    // Response link
    input logic                rsp_valid,
    input logic                rsp_head,
    input dest_t               rsp_dst,
    input logic [RSP_PL_W-1:0] rsp_payload
);

  import jv_bw_mon_pkg::*;

  typedef struct packed {
    dest_t            src;
    logic [TAG_W-1:0] tag;
    visit_t           visit;
  } entry_t;

  bit     enabled;
  entry_t waiting[$];
  entry_t serving[$];
  longint last_edge;

  initial enabled = $test$plusargs("bw_breakdown");

  always @(posedge clk_i) begin
    if (enabled) begin
      longint span;
      span = longint'($time) - last_edge;
      if (last_edge != 0) begin
        if (period == 0) period = span;
        else if (span != period) error($sformatf("bank %0d: clock edge %0d after the last",
                                                 node_i, span));
      end
      last_edge = longint'($time);
    end

    if (enabled && !rst_ni) begin
      waiting.delete();
      serving.delete();
      bank_queue[node_i] = '0;
    end else if (enabled) begin
      req_head_t head;
      rsp_pl_t   flit;
      head = req_head_t'(req_payload[FLIT_DATA_W-1:0]);
      flit = rsp_pl_t'(rsp_payload);
      bank_seen[node_i] = 1'b1;

      // Head arrives, and may issue in the same cycle
      if (req_valid && req_head) begin
        entry_t entry;
        entry              = '0;
        entry.src          = head.src;
        entry.tag          = head.tag;
        entry.visit.bank   = node_i;
        entry.visit.addr   = head.addr;
        entry.visit.op     = head.op;
        entry.visit.arrive = 64'($time);
        waiting.push_back(entry);
      end

      if (issue) begin
        if (waiting.size() == 0) begin
          error($sformatf("bank %0d: issue with no head waiting", node_i));
        end else begin
          entry_t entry;
          entry             = waiting.pop_front();
          entry.visit.issue = 64'($time);
          serving.push_back(entry);
        end
      end

      // Responses leave in issue order
      if (rsp_valid && rsp_head) begin
        if (serving.size() == 0) begin
          error($sformatf("bank %0d: response with no request issued", node_i));
        end else begin
          entry_t entry;
          entry = serving.pop_front();
          if (rsp_dst != entry.src || flit.tag != entry.tag) begin
            error($sformatf("bank %0d: response to %h tag %0d, oldest issued %h tag %0d", node_i,
                            rsp_dst, flit.tag, entry.src, entry.tag));
          end
          entry.visit.first_out = 64'($time);
          visits[visit_key(entry.src, entry.tag)].push_back(entry.visit);
        end
      end

      if (reads_open != 0) begin
        bank_queue[node_i] = sampled(bank_queue[node_i], waiting.size(), waiting.size());
      end
    end
  end

endmodule

bind jv_smem_bank jv_bw_bank_mon u_bw_bank_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .node_i     (node_i),
    .req_valid  (req_in.valid),
    .req_head   (req_in.head),
    .req_payload(req_in.payload),
    .issue      (u_ingress.cand_valid_o && u_ingress.issue_i),
    .rsp_valid  (rsp_out.valid),
    .rsp_head   (rsp_out.head),
    .rsp_dst    (rsp_out.dst),
    .rsp_payload(rsp_out.payload)
);
