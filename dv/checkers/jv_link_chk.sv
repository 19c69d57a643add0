// ============================================================================
// jv_link_chk.sv : Credit and framing rules of one mesh link
// ============================================================================

module jv_link_chk #(
    parameter string       KIND  = "link",
    parameter int unsigned DEPTH = jv_pkg::VC_DEPTH,
    // Response link: packets of one flit or four
    parameter bit          RESPONSE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Position for messages: node and port or endpoint slot
    input int node_i,
    input int slot_i,

    // Receiver reset alone: the sender reloads its credits
    input logic reload_i,

    input logic                             valid,
    input logic                             vc,
    input logic                             head,
    input logic                             tail,
    input jv_pkg::dest_t                    dst,
    input logic          [jv_pkg::N_VC-1:0] credit
);

  localparam int unsigned N_VC = jv_pkg::N_VC;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Shadow of the sender's credits and packet state
  // ==========================================================================
  int            shadow_q [N_VC];
  logic          in_pkt_q [N_VC];
  jv_pkg::dest_t pkt_dst_q[N_VC];
  int            length_q [N_VC];

  for (genvar v = 0; v < N_VC; v++) begin : g_vc
    logic sent;
    int   shadow_next;

    assign sent        = valid && (vc == 1'(v));
    assign shadow_next = shadow_q[v] - int'(sent) + int'(credit[v]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || reload_i) begin
        shadow_q[v] <= DEPTH;
        in_pkt_q[v] <= 1'b0;
      end else begin
        shadow_q[v] <= shadow_next;
        if (sent) begin
          in_pkt_q[v] <= !tail;
          length_q[v] <= head ? 1 : length_q[v] + 1;
          if (head) begin
            pkt_dst_q[v] <= dst;
          end
        end
      end
    end

    // A flit needs a credit held or arriving in the same cycle
    a_credit_held :
    assert property (disable iff (!rst_ni || reload_i)
      sent |-> (shadow_q[v] + int'(credit[v]) >= 1))
    else $error("%s %0d/%0d: flit on VC %0d sent without a credit", KIND, node_i, slot_i, v);

    // Credits never exceed the receiver's buffer
    a_credit_bound :
    assert property (disable iff (!rst_ni || reload_i) shadow_next <= DEPTH)
    else $error("%s %0d/%0d: VC %0d credits above %0d", KIND, node_i, slot_i, v, DEPTH);

    // Framing: a packet opens with a head and closes with a tail
    a_head_first :
    assert property (disable iff (!rst_ni || reload_i) sent && !in_pkt_q[v] |-> head)
    else $error("%s %0d/%0d: VC %0d body flit without a head", KIND, node_i, slot_i, v);

    a_no_interleave :
    assert property (disable iff (!rst_ni || reload_i) sent && in_pkt_q[v] |-> !head)
    else $error("%s %0d/%0d: VC %0d head inside an open packet", KIND, node_i, slot_i, v);

    if (RESPONSE) begin : g_response
      a_packet_length :
      assert property (disable iff (!rst_ni || reload_i)
        sent && tail |-> (head || (length_q[v] + 1 == int'(jv_router_pkg::RSP_LONG_FLITS))))
      else $error("%s %0d/%0d: VC %0d response packet of %0d flits", KIND, node_i, slot_i, v,
                  length_q[v] + 1);
    end

    a_dst_stable :
    assert property (disable iff (!rst_ni || reload_i)
      sent && in_pkt_q[v] |-> (dst == pkt_dst_q[v]))
    else $error("%s %0d/%0d: VC %0d destination changed inside a packet", KIND, node_i, slot_i, v);
  end

  // ==========================================================================
  // Known values
  // ==========================================================================
  a_valid_known :
  assert property (!$isunknown(valid))
  else $error("%s %0d/%0d: valid unknown", KIND, node_i, slot_i);

  a_credit_known :
  assert property (!$isunknown(credit))
  else $error("%s %0d/%0d: credit unknown", KIND, node_i, slot_i);

  a_side_known :
  assert property (valid |-> !$isunknown({vc, head, tail, dst}))
  else $error("%s %0d/%0d: sideband unknown", KIND, node_i, slot_i);

endmodule
