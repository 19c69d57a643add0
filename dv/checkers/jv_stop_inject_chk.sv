// ============================================================================
// jv_stop_inject_chk.sv : Bound assertions for jv_stop_inject
// ============================================================================

module jv_stop_inject_chk #(
    parameter  int unsigned            N_EP     = 2,
    parameter  logic        [N_EP-1:0] EP_EN    = '1,
    parameter  logic [N_EP-1:0][jv_pkg::N_VC-1:0] VC_EN = '1,
    parameter  int unsigned            LINK_DEPTH = jv_router_pkg::LINK_DEPTH,
    localparam int unsigned            N_VC     = jv_pkg::N_VC,
    localparam int unsigned            EP_W     = (N_EP > 1) ? $clog2(N_EP) : 1,
    localparam int unsigned            CREDIT_W =
        $clog2(((LINK_DEPTH > jv_pkg::VC_DEPTH) ? LINK_DEPTH : jv_pkg::VC_DEPTH) + 1)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic          [N_EP-1:0]               ep_valid_i,
    input logic          [N_EP-1:0]               ep_vc_i,
    input logic          [N_EP-1:0]               ep_head_i,
    input logic          [N_EP-1:0]               ep_tail_i,
    input jv_pkg::dest_t                          ep_dst_i     [N_EP],
    input logic          [N_EP-1:0][    N_VC-1:0] ep_credit_o,
    input logic          [N_EP-1:0]               ep_off_i,
    input logic          [N_EP-1:0]               ep_reset_i,
    input logic                                   link_valid_o,
    input logic                                   link_vc_o,
    input logic                                   link_head_o,
    input logic                                   link_tail_o,
    input jv_pkg::dest_t                          link_dst_o,
    input logic          [N_VC-1:0]               link_credit_i,
    input logic          [N_EP-1:0][    N_VC-1:0] take,
    input logic          [N_VC-1:0][CREDIT_W-1:0] credit_cnt_q,
    input logic          [N_VC-1:0]               lock_q,
    input logic          [N_VC-1:0][    EP_W-1:0] lock_ep_q,
    input logic          [N_VC-1:0]               vc_request,
    input logic                                   send,
    input logic                                   send_vc,
    input logic          [EP_W-1:0]               send_ep
);

  localparam int unsigned VC_DEPTH = jv_pkg::VC_DEPTH;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Router side
  // ==========================================================================
  jv_link_chk #(
      .KIND ("stop injection"),
      .DEPTH(LINK_DEPTH)
  ) u_link (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .node_i  (0),
      .slot_i  (-1),
      .reload_i(1'b0),
      .valid   (link_valid_o),
      .vc      (link_vc_o),
      .head    (link_head_o),
      .tail    (link_tail_o),
      .dst     (link_dst_o),
      .credit  (link_credit_i)
  );

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
    a_count_bound :
    assert property (credit_cnt_q[vc] <= CREDIT_W'(LINK_DEPTH))
    else $error("stop injection: credit count above %0d", LINK_DEPTH);

    // A VC with a flit and a credit waits at most one cycle for the other
    // VC, also while a packet on the other VC is stalled halfway
    a_vc_interleave :
    assert property (vc_request[vc] && !(send && (send_vc == 1'(vc))) |=>
                         !vc_request[vc] || (send && (send_vc == 1'(vc))))
    else $error("stop injection: VC %0d held behind the other VC", vc);

    // A packet keeps its VC of the router link from head to tail
    a_lock_holds :
    assert property (send && (send_vc == 1'(vc)) && lock_q[vc] |-> (send_ep == lock_ep_q[vc]))
    else $error("stop injection: packets of two endpoints interleaved on VC %0d", vc);
  end

  a_one_take :
  assert property ($onehot0(take))
  else $error("stop injection: more than one flit taken");

  // ==========================================================================
  // Endpoint side
  // ==========================================================================
  for (genvar ep = 0; ep < N_EP; ep++) begin : g_ep
    if (EP_EN[ep]) begin : g_on
      jv_link_chk #(
          .KIND("stop injection endpoint")
      ) u_link (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .node_i  (0),
          .slot_i  (ep),
          .reload_i(ep_reset_i[ep]),
          .valid   (ep_valid_i[ep] && !ep_off_i[ep]),
          .vc      (ep_vc_i[ep]),
          .head    (ep_head_i[ep]),
          .tail    (ep_tail_i[ep]),
          .dst     (ep_dst_i[ep]),
          .credit  (ep_credit_o[ep])
      );

      // An endpoint sends only on the VCs that have a buffer
      a_vc_built :
      assert property (ep_valid_i[ep] && !ep_off_i[ep] |-> VC_EN[ep][ep_vc_i[ep]])
      else $error("stop injection endpoint %0d: flit on VC %0d, which has no buffer", ep,
                  ep_vc_i[ep]);

      // Occupancy of the endpoint buffers
      int occupancy_q[N_VC];

      for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
        logic hit;

        assign hit = ep_valid_i[ep] && !ep_off_i[ep] && (ep_vc_i[ep] == 1'(vc));

        always_ff @(posedge clk_i) begin
          if (!rst_ni) begin
            occupancy_q[vc] <= 0;
          end else begin
            occupancy_q[vc] <= occupancy_q[vc] + int'(hit) - int'(take[ep][vc]);
          end
        end

        a_buffer_bound :
        assert property (occupancy_q[vc] <= VC_DEPTH)
        else $error("stop injection endpoint %0d: VC %0d buffer overflow", ep, vc);

        // The endpoint must be drained, with no open packet, before its reset
        a_quiet_at_reset :
        assert property ($rose(
            ep_reset_i[ep]
        ) |-> (occupancy_q[vc] == 0) && !(lock_q[vc] && (lock_ep_q[vc] == EP_W'(ep))))
        else $error("stop injection endpoint %0d: reset with VC %0d traffic pending", ep, vc);
      end

      a_no_credit_while_off :
      assert property (ep_off_i[ep] |-> (ep_credit_o[ep] == '0))
      else $error("stop injection endpoint %0d: credit given while off", ep);
    end else begin : g_off
      a_absent_quiet :
      assert property (!ep_valid_i[ep] && (ep_credit_o[ep] == '0))
      else $error("stop injection endpoint %0d: absent endpoint active", ep);
    end
  end

endmodule

bind jv_stop_inject jv_stop_inject_chk #(
    .N_EP      (N_EP),
    .EP_EN     (EP_EN),
    .VC_EN     (VC_EN),
    .LINK_DEPTH(LINK_DEPTH)
) u_stop_inject_chk (.*);
