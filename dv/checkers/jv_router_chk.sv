// ============================================================================
// jv_router_chk.sv : Bound assertions for jv_router
// ============================================================================

module jv_router_chk
  import jv_router_pkg::*;
#(
    parameter  int unsigned MESH_COLS = 4,
    parameter  int unsigned MESH_ROWS = 4,
    parameter  int unsigned X         = 0,
    parameter  int unsigned Y         = 0,
    parameter  int unsigned PAYLOAD_W = jv_pkg::REQ_PL_W,
    localparam int unsigned N_VC      = jv_pkg::N_VC,
    localparam int unsigned CREDIT_W  = $clog2(jv_pkg::VC_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          [N_PORTS-1:0]           in_valid,
    input logic          [N_PORTS-1:0]           in_vc,
    input logic          [N_PORTS-1:0]           in_head,
    input logic          [N_PORTS-1:0]           in_tail,
    input jv_pkg::dest_t                         in_dst    [N_PORTS],
    input logic          [N_PORTS-1:0][N_VC-1:0] in_credit,
    input logic          [N_PORTS-1:0]           out_valid,
    input logic          [N_PORTS-1:0]           out_vc,
    input logic          [N_PORTS-1:0]           out_head,
    input logic          [N_PORTS-1:0]           out_tail,
    input jv_pkg::dest_t                         out_dst   [N_PORTS],
    input logic          [N_PORTS-1:0][N_VC-1:0] out_credit,

    input logic [N_PORTS-1:0][  N_VC-1:0]               cand_head,
    input logic [N_PORTS-1:0][  N_VC-1:0]               cand_tail,
    input logic [N_PORTS-1:0]                           in_pick_vc,
    input logic [N_PORTS-1:0]                           out_grant_valid,
    input logic [N_PORTS-1:0][PORT_W-1:0]               out_grant_idx,
    input logic [N_PORTS-1:0][  N_VC-1:0]               consume,
    input logic [N_PORTS-1:0][  N_VC-1:0][CREDIT_W-1:0] credit_cnt_q,
    input logic [N_PORTS-1:0][  N_VC-1:0]               vc_owned_q,
    input logic [N_PORTS-1:0][  N_VC-1:0][  PORT_W-1:0] vc_owner_q
);

  localparam int unsigned VC_DEPTH = jv_pkg::VC_DEPTH;
  localparam int unsigned N_NODES = MESH_COLS * MESH_ROWS;
  localparam logic [N_PORTS-1:0] PORT_EN = port_enable(MESH_COLS, MESH_ROWS, X, Y);
  localparam logic [jv_pkg::MAX_NODES-1:0][PORT_W-1:0] ROUTE = route_table(
      MESH_COLS, MESH_ROWS, X, Y
  );

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar port = 0; port < N_PORTS; port++) begin : g_port
    if (PORT_EN[port]) begin : g_on
      // ======================================================================
      // Link rules on both directions
      // ======================================================================
      jv_link_chk #(
          .KIND("router input")
      ) u_in_link (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .node_i  (int'(Y * MESH_COLS + X)),
          .slot_i  (port),
          .reload_i(1'b0),
          .valid   (in_valid[port]),
          .vc      (in_vc[port]),
          .head    (in_head[port]),
          .tail    (in_tail[port]),
          .dst     (in_dst[port]),
          .credit  (in_credit[port])
      );

      jv_link_chk #(
          .KIND("router output")
      ) u_out_link (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .node_i  (int'(Y * MESH_COLS + X)),
          .slot_i  (port),
          .reload_i(1'b0),
          .valid   (out_valid[port]),
          .vc      (out_vc[port]),
          .head    (out_head[port]),
          .tail    (out_tail[port]),
          .dst     (out_dst[port]),
          .credit  (out_credit[port])
      );

      // ======================================================================
      // Routing
      // ======================================================================
      logic [PORT_W-1:0] in_route;

      assign in_route = ROUTE[in_dst[port].node];

      a_dst_in_mesh :
      assert property (in_valid[port] && in_head[port] |-> (32'(in_dst[port].node) < N_NODES))
      else $error("router(%0d,%0d): destination %0d outside the mesh", X, Y, in_dst[port].node);

      // Dimension order: no U-turn, and no turn back into X after Y
      if (port != PORT_LOCAL) begin : g_no_uturn
        a_no_uturn :
        assert property (in_valid[port] && in_head[port] |-> (in_route != PORT_W'(port)))
        else $error("router(%0d,%0d): U-turn on port %0d", X, Y, port);
      end

      if (port == PORT_NORTH || port == PORT_SOUTH) begin : g_y_only
        a_y_stays_y :
        assert property (
          in_valid[port] && in_head[port] |->
              (in_route != PORT_EAST) && (in_route != PORT_WEST))
        else $error("router(%0d,%0d): Y-to-X turn on port %0d", X, Y, port);
      end

      // ======================================================================
      // Output credit counters
      // ======================================================================
      for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
        a_count_bound :
        assert property (credit_cnt_q[port][vc] <= CREDIT_W'(VC_DEPTH))
        else $error("router(%0d,%0d): credit count above VC_DEPTH", X, Y);

        a_no_credit_no_grant :
        assert property (
          consume[port][vc] |-> (credit_cnt_q[port][vc] != '0) || out_credit[port][vc])
        else $error("router(%0d,%0d): grant without a credit", X, Y);
      end

      // ======================================================================
      // Wormhole ownership and VC preservation
      // ======================================================================
      logic [PORT_W-1:0] winner;
      logic              winner_vc;
      logic              winner_head;
      logic              winner_tail;

      assign winner      = out_grant_idx[port];
      assign winner_vc   = in_pick_vc[winner];
      assign winner_head = cand_head[winner][winner_vc];
      assign winner_tail = cand_tail[winner][winner_vc];

      a_head_claims_free_vc :
      assert property (out_grant_valid[port] && winner_head |-> !vc_owned_q[port][winner_vc])
      else $error("router(%0d,%0d): head granted an owned output VC", X, Y);

      a_body_follows_owner :
      assert property (
        out_grant_valid[port] && !winner_head |->
            vc_owned_q[port][winner_vc] && (vc_owner_q[port][winner_vc] == winner))
      else $error("router(%0d,%0d): body flit granted to a VC it does not own", X, Y);

      // Grant seen two cycles earlier, against the flit on the link now
      logic [1:0] grant_valid_q;
      logic [1:0] grant_vc_q;
      logic [1:0] grant_head_q;
      logic [1:0] grant_tail_q;

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          grant_valid_q <= '0;
        end else begin
          grant_valid_q <= {grant_valid_q[0], out_grant_valid[port]};
        end
        grant_vc_q   <= {grant_vc_q[0], winner_vc};
        grant_head_q <= {grant_head_q[0], winner_head};
        grant_tail_q <= {grant_tail_q[0], winner_tail};
      end

      a_flit_follows_grant :
      assert property (out_valid[port] == grant_valid_q[1])
      else $error("router(%0d,%0d): output %0d valid without a grant", X, Y, port);

      a_vc_kept :
      assert property (
        out_valid[port] |->
            (out_vc[port] == grant_vc_q[1]) && (out_head[port] == grant_head_q[1]) &&
            (out_tail[port] == grant_tail_q[1]))
      else $error("router(%0d,%0d): output flit differs from its grant", X, Y);
    end else begin : g_off
      // Edge port: tied off by the parent, silent here
      a_edge_quiet_in :
      assert property (!in_valid[port] && (out_credit[port] == '0))
      else $error("router(%0d,%0d): edge port %0d not tied off", X, Y, port);

      a_edge_quiet_out :
      assert property (!out_valid[port] && (in_credit[port] == '0))
      else $error("router(%0d,%0d): edge port %0d active", X, Y, port);
    end
  end

endmodule

bind jv_router jv_router_chk #(
    .MESH_COLS(MESH_COLS),
    .MESH_ROWS(MESH_ROWS),
    .X        (X),
    .Y        (Y),
    .PAYLOAD_W(PAYLOAD_W)
) u_router_chk (.*);
