// ============================================================================
// jv_ni_cov.sv : NI arbitration and reorder cover points
// ============================================================================

module jv_ni_cov
  import jv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requester ports, instruction cache, LSU and VLSU in bits 0 to 2
    input logic [2:0] req_valid,
    input logic [2:0] req_ready,
    input logic [2:0] rsp_valid,
    input logic [2:0] rsp_ready,
    input logic [2:0] rsp_last,

    // Request link
    input logic    tx_valid,
    input logic    tx_head,
    input req_pl_t tx_payload,

    // Response link
    input logic    rx_valid,
    input logic    rx_head,
    input logic    rx_tail,
    input rsp_pl_t rx_payload
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned OPEN_W = 6;

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  logic [1:0] presenting;

  assign presenting = 2'(req_valid[0]) + 2'(req_valid[1]) + 2'(req_valid[2]);

  c_ni_arb_two :
  cover property (presenting == 2'd2);
  c_ni_arb_three :
  cover property (presenting == 2'd3);

  // ==========================================================================
  // Reorder
  // ==========================================================================
  // Tags are kept in the order their heads left. A response that is not for
  // the oldest is out of order for its requester only when one requester
  // has requests open, because the tag ranges of the requesters are not
  // seen at the ports.
  logic      [      2:0][OPEN_W-1:0] open_q;
  logic      [TAG_W-1:0]             sent_q     [$];
  logic                              rx_oldest;
  logic                              rx_younger;
  logic                              one_open;
  logic      [TAG_W-1:0]             rx_tag;
  req_head_t                         tx_fields;

  assign rx_tag    = rx_payload.tag;
  assign tx_fields = req_head_t'(tx_payload.data);
  assign one_open  = ((open_q[0] != '0) + (open_q[1] != '0) + (open_q[2] != '0)) == 1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int p = 0; p < 3; p++) begin
        open_q[p] <= open_q[p] + OPEN_W'(req_valid[p] && req_ready[p])
                     - OPEN_W'(rsp_valid[p] && rsp_ready[p] && rsp_last[p]);
      end
    end
  end

  always_comb begin
    rx_oldest  = 1'b0;
    rx_younger = 1'b0;
    if (rx_valid && rx_head && sent_q.size() != 0) begin
      rx_oldest  = (sent_q[0] == rx_tag) && (sent_q.size() >= 2);
      rx_younger = (sent_q[0] != rx_tag);
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_q.delete();
    end else begin
      if (rx_valid && rx_tail) begin
        foreach (sent_q[i]) begin
          if (sent_q[i] == rx_tag) begin
            sent_q.delete(i);
            break;
          end
        end
      end
      if (tx_valid && tx_head) begin
        sent_q.push_back(tx_fields.tag);
      end
    end
  end

  c_ni_rsp_out_of_order :
  cover property (rx_younger && one_open);
  c_ni_rsp_in_order_bypass :
  cover property (rx_oldest);
  c_ni_rsp_backpressure :
  cover property ((rsp_valid & ~rsp_ready) != '0);

endmodule

bind jv_ni jv_ni_cov u_ni_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_valid ({vlsu.req_valid, lsu.req_valid, icache.req_valid}),
    .req_ready ({vlsu.req_ready, lsu.req_ready, icache.req_ready}),
    .rsp_valid ({vlsu.rsp_valid, lsu.rsp_valid, icache.rsp_valid}),
    .rsp_ready ({vlsu.rsp_ready, lsu.rsp_ready, icache.rsp_ready}),
    .rsp_last  ({vlsu.rsp_last, lsu.rsp_last, icache.rsp_last}),
    .tx_valid  (req_out.valid),
    .tx_head   (req_out.head),
    .tx_payload(jv_pkg::req_pl_t'(req_out.payload)),
    .rx_valid  (rsp_in.valid),
    .rx_head   (rsp_in.head),
    .rx_tail   (rsp_in.tail),
    .rx_payload(jv_pkg::rsp_pl_t'(rsp_in.payload))
);
