// ============================================================================
// jv_stop_eject.sv : Steers router output flits to endpoints
// ============================================================================

module jv_stop_eject #(
    parameter  int unsigned                              N_EP      = 2,
    parameter  logic        [N_EP-1:0]                   EP_EN     = '1,
    parameter  logic        [N_EP-1:0][             1:0] EP_ID     = '0,
    // VCs that get a buffer at each endpoint
    parameter  logic        [N_EP-1:0][jv_pkg::N_VC-1:0] VC_EN     = '1,
    parameter  int unsigned                              PAYLOAD_W = jv_pkg::REQ_PL_W,
    localparam int unsigned                              N_VC      = jv_pkg::N_VC
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [jv_pkg::NODE_W-1:0] node_i,

    // Router local output
    input  logic                          link_valid_i,
    input  logic                          link_vc_i,
    input  logic                          link_head_i,
    input  logic                          link_tail_i,
    input  jv_pkg::dest_t                 link_dst_i,
    input  logic          [PAYLOAD_W-1:0] link_payload_i,
    output logic          [     N_VC-1:0] link_credit_o,

    // Endpoint links
    output logic          [     N_EP-1:0]           ep_valid_o,
    output logic          [     N_EP-1:0]           ep_vc_o,
    output logic          [     N_EP-1:0]           ep_head_o,
    output logic          [     N_EP-1:0]           ep_tail_o,
    output jv_pkg::dest_t                           ep_dst_o    [N_EP],
    output logic          [PAYLOAD_W-1:0]           ep_payload_o[N_EP],
    input  logic          [     N_EP-1:0][N_VC-1:0] ep_credit_i,

    // Endpoint off (reset or isolated): nothing is sent to it
    input logic [N_EP-1:0] ep_off_i,
    // Endpoint in reset: its credits are reloaded
    input logic [N_EP-1:0] ep_reset_i
);

  localparam int unsigned VC_DEPTH = jv_pkg::VC_DEPTH;
  localparam int unsigned CREDIT_W = $clog2(VC_DEPTH + 1);

  typedef struct packed {
    logic                 head;
    logic                 tail;
    jv_pkg::dest_t        dst;
    logic [PAYLOAD_W-1:0] payload;
  } flit_t;

  localparam int unsigned FLIT_W = $bits(flit_t);

  flit_t                                    link_flit;
  logic  [N_EP-1:0][N_VC-1:0]               hit;
  logic  [N_EP-1:0][N_VC-1:0]               take;
  logic  [N_EP-1:0][N_VC-1:0][CREDIT_W-1:0] credit_cnt_q;
  logic                                     node_match;
  logic  [N_VC-1:0]                         drop;

  assign link_flit = '{
          head: link_head_i,
          tail: link_tail_i,
          dst: link_dst_i,
          payload: link_payload_i
      };

  assign node_match = (link_dst_i.node == node_i);

  // ==========================================================================
  // Endpoint buffers, bypassed when empty
  // ==========================================================================
  for (genvar ep = 0; ep < N_EP; ep++) begin : g_ep
    if (EP_EN[ep]) begin : g_on
      flit_t            cand         [N_VC];
      logic  [N_VC-1:0] cand_valid;
      logic  [N_VC-1:0] eligible;
      logic  [N_VC-1:0] buffer_valid;
      logic             send;
      logic             send_vc;

      for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
        localparam logic VC_ID = 1'(vc);

        flit_t buffer_flit;
        logic  credit_ok;

        if (VC_EN[ep][vc]) begin : g_on
          assign hit[ep][vc] = link_valid_i && node_match && (link_vc_i == VC_ID) &&
                             (link_dst_i.ep == EP_ID[ep]);

          // Credits guarantee space, so push_ready_o and count_o are not needed
          /* verilator lint_off PINCONNECTEMPTY */
          jv_fifo #(
              .WIDTH(FLIT_W),
              .DEPTH(VC_DEPTH)
          ) u_buffer (
              .clk_i       (clk_i),
              .rst_ni      (rst_ni),
              .push_valid_i(hit[ep][vc] && !(take[ep][vc] && !buffer_valid[vc])),
              .push_ready_o(),
              .push_data_i (link_flit),
              .pop_valid_o (buffer_valid[vc]),
              .pop_ready_i (take[ep][vc] && buffer_valid[vc]),
              .pop_data_o  (buffer_flit),
              .count_o     ()
          );
          /* verilator lint_on PINCONNECTEMPTY */

          assign cand[vc] = buffer_valid[vc] ? buffer_flit : link_flit;
          assign cand_valid[vc] = buffer_valid[vc] || hit[ep][vc];

          // Endpoint credits, reloaded while the endpoint is in reset
          assign credit_ok = (credit_cnt_q[ep][vc] != '0) || (ep_credit_i[ep][vc] && !ep_reset_i[ep]);
          assign eligible[vc] = cand_valid[vc] && credit_ok && !ep_off_i[ep];
          assign take[ep][vc] = send && (send_vc == VC_ID);

          always_ff @(posedge clk_i) begin
            if (!rst_ni || ep_reset_i[ep]) begin
              credit_cnt_q[ep][vc] <= CREDIT_W'(VC_DEPTH);
            end else if (ep_credit_i[ep][vc] != take[ep][vc]) begin
              credit_cnt_q[ep][vc] <= take[ep][vc] ? credit_cnt_q[ep][vc] - 1'b1
                                                 : credit_cnt_q[ep][vc] + 1'b1;
            end
          end
        end else begin : g_off
          // A flit on this VC is not steered here, so it is dropped
          logic unused_vc;

          assign hit[ep][vc] = 1'b0;
          assign buffer_valid[vc] = 1'b0;
          assign buffer_flit = '0;
          assign credit_ok = 1'b0;
          assign cand[vc] = '0;
          assign cand_valid[vc] = 1'b0;
          assign eligible[vc] = 1'b0;
          assign take[ep][vc] = 1'b0;
          assign credit_cnt_q[ep][vc] = '0;
          assign unused_vc            = ^{buffer_flit, buffer_valid[vc], cand_valid[vc], credit_ok,
                                          ep_credit_i[ep][vc], send_vc};
        end
      end

      // VC choice toward the endpoint
      /* verilator lint_off PINCONNECTEMPTY */
      jv_rr_arb #(
          .N(N_VC)
      ) u_vc_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .req_i        (eligible),
          .advance_i    (send),
          .grant_o      (),
          .grant_idx_o  (send_vc),
          .grant_valid_o(send)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign ep_valid_o[ep]   = send;
      assign ep_vc_o[ep]      = send_vc;
      assign ep_head_o[ep]    = cand[send_vc].head;
      assign ep_tail_o[ep]    = cand[send_vc].tail;
      assign ep_dst_o[ep]     = cand[send_vc].dst;
      assign ep_payload_o[ep] = cand[send_vc].payload;
    end else begin : g_off
      logic unused_endpoint;

      assign unused_endpoint  = ^{ep_credit_i[ep], ep_off_i[ep], ep_reset_i[ep], credit_cnt_q[ep]};
      assign hit[ep]          = '0;
      assign take[ep]         = '0;
      assign credit_cnt_q[ep] = '0;
      assign ep_valid_o[ep]   = 1'b0;
      assign ep_vc_o[ep]      = 1'b0;
      assign ep_head_o[ep]    = 1'b0;
      assign ep_tail_o[ep]    = 1'b0;
      assign ep_dst_o[ep]     = '0;
      assign ep_payload_o[ep] = '0;
    end
  end

  // ==========================================================================
  // Router credit return
  // ==========================================================================
  // A flit for an endpoint that is not at this node is discarded, and its
  // credit is returned so that the network keeps draining.
  logic [N_VC-1:0][CREDIT_W-1:0] owed_q;
  logic [N_VC-1:0][CREDIT_W-1:0] leave_cnt;

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_return
    localparam logic VC_ID = 1'(vc);

    logic steered;

    always_comb begin
      steered       = 1'b0;
      leave_cnt[vc] = '0;
      for (int unsigned ep = 0; ep < N_EP; ep++) begin
        steered       = steered || hit[ep][vc];
        leave_cnt[vc] = leave_cnt[vc] + CREDIT_W'(take[ep][vc]);
      end
      leave_cnt[vc] = leave_cnt[vc] + CREDIT_W'(drop[vc]);
    end

    assign drop[vc] = link_valid_i && (link_vc_i == VC_ID) && !steered;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        owed_q[vc] <= '0;
      end else begin
        owed_q[vc] <= owed_q[vc] + leave_cnt[vc] - CREDIT_W'(link_credit_o[vc]);
      end
    end

    assign link_credit_o[vc] = (owed_q[vc] != '0);
  end

endmodule
