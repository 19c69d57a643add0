// ============================================================================
// jv_stop_eject_chk.sv : Bound assertions for jv_stop_eject
// ============================================================================

module jv_stop_eject_chk #(
    parameter  int unsigned            N_EP     = 2,
    parameter  logic        [N_EP-1:0] EP_EN    = '1,
    localparam int unsigned            N_VC     = jv_pkg::N_VC,
    localparam int unsigned            CREDIT_W = $clog2(jv_pkg::VC_DEPTH + 1)
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic          [jv_pkg::NODE_W-1:0]               node_i,
    input logic                                             link_valid_i,
    input logic                                             link_vc_i,
    input logic                                             link_head_i,
    input logic                                             link_tail_i,
    input jv_pkg::dest_t                                    link_dst_i,
    input logic          [N_VC-1:0]                         link_credit_o,
    input logic          [N_EP-1:0]                         ep_valid_o,
    input logic          [N_EP-1:0]                         ep_vc_o,
    input logic          [N_EP-1:0]                         ep_head_o,
    input logic          [N_EP-1:0]                         ep_tail_o,
    input jv_pkg::dest_t                                    ep_dst_o     [N_EP],
    input logic          [N_EP-1:0][N_VC-1:0]               ep_credit_i,
    input logic          [N_EP-1:0]                         ep_off_i,
    input logic          [N_EP-1:0]                         ep_reset_i,
    input logic          [N_EP-1:0][N_VC-1:0]               hit,
    input logic          [N_EP-1:0][N_VC-1:0]               take,
    input logic          [N_EP-1:0][N_VC-1:0][CREDIT_W-1:0] credit_cnt_q,
    input logic          [N_VC-1:0]                         drop
);

  localparam int unsigned VC_DEPTH = jv_pkg::VC_DEPTH;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Router side
  // ==========================================================================
  jv_link_chk #(
      .KIND("stop ejection")
  ) u_link (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .node_i  (int'(node_i)),
      .slot_i  (-1),
      .reload_i(1'b0),
      .valid   (link_valid_i),
      .vc      (link_vc_i),
      .head    (link_head_i),
      .tail    (link_tail_i),
      .dst     (link_dst_i),
      .credit  (link_credit_o)
  );

  // Every flit is for an endpoint present at this node
  a_no_drop :
  assert property (drop == '0)
  else $error("stop %0d: flit for %0d/%0d discarded", node_i, link_dst_i.node, link_dst_i.ep);

  // ==========================================================================
  // Endpoint side
  // ==========================================================================
  for (genvar ep = 0; ep < N_EP; ep++) begin : g_ep
    if (EP_EN[ep]) begin : g_on
      jv_link_chk #(
          .KIND("stop ejection endpoint")
      ) u_link (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .node_i  (int'(node_i)),
          .slot_i  (ep),
          .reload_i(ep_reset_i[ep]),
          .valid   (ep_valid_o[ep]),
          .vc      (ep_vc_o[ep]),
          .head    (ep_head_o[ep]),
          .tail    (ep_tail_o[ep]),
          .dst     (ep_dst_o[ep]),
          .credit  (ep_credit_i[ep] & {N_VC{!ep_reset_i[ep]}})
      );

      int occupancy_q[N_VC];

      for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
        always_ff @(posedge clk_i) begin
          if (!rst_ni) begin
            occupancy_q[vc] <= 0;
          end else begin
            occupancy_q[vc] <= occupancy_q[vc] + int'(hit[ep][vc]) - int'(take[ep][vc]);
          end
        end

        a_buffer_bound :
        assert property (occupancy_q[vc] <= VC_DEPTH)
        else $error("stop %0d endpoint %0d: VC %0d buffer overflow", node_i, ep, vc);

        a_count_bound :
        assert property (credit_cnt_q[ep][vc] <= CREDIT_W'(VC_DEPTH))
        else $error("stop %0d endpoint %0d: credit count above VC_DEPTH", node_i, ep);
      end

      // Nothing is sent to an endpoint that is off, and nothing is addressed
      // to it by the network
      a_nothing_sent_off :
      assert property (ep_off_i[ep] |-> !ep_valid_o[ep])
      else $error("stop %0d: flit sent to endpoint %0d while off", node_i, ep);

      a_nothing_arrives_off :
      assert property (ep_off_i[ep] |-> (hit[ep] == '0))
      else $error("stop %0d: flit addressed to endpoint %0d while off", node_i, ep);
    end else begin : g_off
      a_absent_quiet :
      assert property (!ep_valid_o[ep] && (ep_credit_i[ep] == '0))
      else $error("stop %0d: absent endpoint %0d active", node_i, ep);
    end
  end

endmodule

bind jv_stop_eject jv_stop_eject_chk #(
    .N_EP (N_EP),
    .EP_EN(EP_EN)
) u_stop_eject_chk (.*);
