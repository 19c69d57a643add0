// ============================================================================
// jv_stop_inject.sv : Packet arbiter from endpoints into a router
// ============================================================================

module jv_stop_inject #(
    parameter  int unsigned                              N_EP      = 2,
    parameter  logic        [N_EP-1:0]                   EP_EN     = '1,
    // VCs that get a buffer at each endpoint
    parameter  logic        [N_EP-1:0][jv_pkg::N_VC-1:0] VC_EN     = '1,
    parameter  int unsigned                              PAYLOAD_W = jv_pkg::REQ_PL_W,
    // Flits the router input buffers per VC
    parameter  int unsigned                              LINK_DEPTH = jv_router_pkg::LINK_DEPTH,
    localparam int unsigned                              N_VC      = jv_pkg::N_VC,
    localparam int unsigned                              EP_W      = (N_EP > 1) ? $clog2(N_EP) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Endpoint links
    input  logic          [     N_EP-1:0]           ep_valid_i,
    input  logic          [     N_EP-1:0]           ep_vc_i,
    input  logic          [     N_EP-1:0]           ep_head_i,
    input  logic          [     N_EP-1:0]           ep_tail_i,
    input  jv_pkg::dest_t                           ep_dst_i    [N_EP],
    input  logic          [PAYLOAD_W-1:0]           ep_payload_i[N_EP],
    output logic          [     N_EP-1:0][N_VC-1:0] ep_credit_o,

    // Endpoint off (reset or isolated): no flit taken, credits held back
    input logic [N_EP-1:0] ep_off_i,
    // Endpoint in reset: credits held back are dropped
    input logic [N_EP-1:0] ep_reset_i,

    // Router local input
    output logic                          link_valid_o,
    output logic                          link_vc_o,
    output logic                          link_head_o,
    output logic                          link_tail_o,
    output jv_pkg::dest_t                 link_dst_o,
    output logic          [PAYLOAD_W-1:0] link_payload_o,
    input  logic          [     N_VC-1:0] link_credit_i
);

  localparam int unsigned VC_DEPTH = jv_pkg::VC_DEPTH;
  localparam int unsigned CREDIT_W = $clog2(((LINK_DEPTH > VC_DEPTH) ? LINK_DEPTH : VC_DEPTH) + 1);

  typedef struct packed {
    logic                 head;
    logic                 tail;
    jv_pkg::dest_t        dst;
    logic [PAYLOAD_W-1:0] payload;
  } flit_t;

  localparam int unsigned FLIT_W = $bits(flit_t);

  flit_t                                    cand       [N_EP][N_VC];
  logic  [N_EP-1:0][N_VC-1:0]               cand_valid;
  logic  [N_EP-1:0][N_VC-1:0]               take;
  logic  [N_EP-1:0][N_VC-1:0][CREDIT_W-1:0] owed_q;

  // ==========================================================================
  // Endpoint buffers, bypassed when empty
  // ==========================================================================
  for (genvar ep = 0; ep < N_EP; ep++) begin : g_ep
    if (EP_EN[ep]) begin : g_on
      flit_t link_flit;

      assign link_flit = '{
              head: ep_head_i[ep],
              tail: ep_tail_i[ep],
              dst: ep_dst_i[ep],
              payload: ep_payload_i[ep]
          };

      for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
        localparam logic VC_ID = 1'(vc);

        logic  hit;
        logic  buffer_valid;
        flit_t buffer_flit;

        if (VC_EN[ep][vc]) begin : g_on

          assign hit = ep_valid_i[ep] && !ep_off_i[ep] && (ep_vc_i[ep] == VC_ID);

          // Credits guarantee space, so push_ready_o and count_o are not needed
          /* verilator lint_off PINCONNECTEMPTY */
          jv_fifo #(
              .WIDTH(FLIT_W),
              .DEPTH(VC_DEPTH)
          ) u_buffer (
              .clk_i       (clk_i),
              .rst_ni      (rst_ni),
              .push_valid_i(hit && !(take[ep][vc] && !buffer_valid)),
              .push_ready_o(),
              .push_data_i (link_flit),
              .pop_valid_o (buffer_valid),
              .pop_ready_i (take[ep][vc]),
              .pop_data_o  (buffer_flit),
              .count_o     ()
          );
          /* verilator lint_on PINCONNECTEMPTY */

          assign cand[ep][vc]       = buffer_valid ? buffer_flit : link_flit;
          assign cand_valid[ep][vc] = buffer_valid || hit;

          // Credit return, held while the endpoint is off
          always_ff @(posedge clk_i) begin
            if (!rst_ni || ep_reset_i[ep]) begin
              owed_q[ep][vc] <= '0;
            end else if (take[ep][vc] != ep_credit_o[ep][vc]) begin
              owed_q[ep][vc] <= take[ep][vc] ? owed_q[ep][vc] + 1'b1 : owed_q[ep][vc] - 1'b1;
            end
          end

          assign ep_credit_o[ep][vc] = (owed_q[ep][vc] != '0) && !ep_off_i[ep];
        end else begin : g_off
          logic unused_vc;

          assign hit                 = 1'b0;
          assign buffer_valid        = 1'b0;
          assign buffer_flit         = '0;
          assign unused_vc           = ^{hit, buffer_valid, buffer_flit, take[ep][vc]};
          assign cand[ep][vc]        = '0;
          assign cand_valid[ep][vc]  = 1'b0;
          assign owed_q[ep][vc]      = '0;
          assign ep_credit_o[ep][vc] = 1'b0;
        end
      end
    end else begin : g_off
      logic unused_endpoint;

      assign unused_endpoint = ^{ep_valid_i[ep], ep_vc_i[ep], ep_head_i[ep], ep_tail_i[ep],
                                 ep_dst_i[ep], ep_payload_i[ep], ep_off_i[ep], ep_reset_i[ep],
                                 take[ep], owed_q[ep]};
      assign cand_valid[ep] = '0;
      assign ep_credit_o[ep] = '0;
      assign owed_q[ep] = '0;

      for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
        assign cand[ep][vc] = '0;
      end
    end
  end

  // ==========================================================================
  // Router credits
  // ==========================================================================
  logic [N_VC-1:0][CREDIT_W-1:0] credit_cnt_q;
  logic [N_VC-1:0]               credit_ok;
  logic [N_VC-1:0]               consume;

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_credit
    assign credit_ok[vc] = (credit_cnt_q[vc] != '0) || link_credit_i[vc];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        credit_cnt_q[vc] <= CREDIT_W'(LINK_DEPTH);
      end else if (link_credit_i[vc] != consume[vc]) begin
        credit_cnt_q[vc] <= consume[vc] ? credit_cnt_q[vc] - 1'b1 : credit_cnt_q[vc] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Packet arbitration per VC
  // ==========================================================================
  // The owner of a VC keeps it from head to tail, so packets of different
  // endpoints never interleave on one VC of the router link.
  logic [N_VC-1:0]           lock_q;
  logic [N_VC-1:0][EP_W-1:0] lock_ep_q;
  logic [N_VC-1:0][N_EP-1:0] eligible;
  logic [N_VC-1:0][EP_W-1:0] ep_pick;
  logic [N_VC-1:0]           vc_request;
  logic                      send;
  logic                      send_vc;
  logic [EP_W-1:0]           send_ep;

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc_arb
    localparam logic VC_ID = 1'(vc);

    for (genvar ep = 0; ep < N_EP; ep++) begin : g_ep
      localparam logic [EP_W-1:0] EP_ID = EP_W'(ep);

      assign eligible[vc][ep] =
          cand_valid[ep][vc] && credit_ok[vc] &&
          (lock_q[vc] ? (lock_ep_q[vc] == EP_ID) : cand[ep][vc].head);
    end

    // Only the index of the endpoint grant is needed
    /* verilator lint_off PINCONNECTEMPTY */
    jv_rr_arb #(
        .N(N_EP)
    ) u_ep_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (eligible[vc]),
        .advance_i    (send && (send_vc == VC_ID)),
        .grant_o      (),
        .grant_idx_o  (ep_pick[vc]),
        .grant_valid_o(vc_request[vc])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        lock_q[vc]    <= 1'b0;
        lock_ep_q[vc] <= '0;
      end else if (send && (send_vc == VC_ID)) begin
        lock_q[vc]    <= !cand[send_ep][vc].tail;
        lock_ep_q[vc] <= send_ep;
      end
    end
  end

  // VC choice
  /* verilator lint_off PINCONNECTEMPTY */
  jv_rr_arb #(
      .N(N_VC)
  ) u_vc_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (vc_request),
      .advance_i    (send),
      .grant_o      (),
      .grant_idx_o  (send_vc),
      .grant_valid_o(send)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign send_ep = ep_pick[send_vc];

  always_comb begin
    take    = '0;
    consume = '0;
    if (send) begin
      take[send_ep][send_vc] = 1'b1;
      consume[send_vc]       = 1'b1;
    end
  end

  // ==========================================================================
  // Link register
  // ==========================================================================
  flit_t link_q;
  logic  link_valid_q;
  logic  link_vc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= send;
    end
  end

  // No enable, because the router reads the fields only while valid is set
  always_ff @(posedge clk_i) begin
    link_vc_q <= send_vc;
    link_q    <= cand[send_ep][send_vc];
  end

  assign link_valid_o   = link_valid_q;
  assign link_vc_o      = link_vc_q;
  assign link_head_o    = link_q.head;
  assign link_tail_o    = link_q.tail;
  assign link_dst_o     = link_q.dst;
  assign link_payload_o = link_q.payload;

endmodule
