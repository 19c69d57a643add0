// ============================================================================
// jv_router_chk.sv : Bound assertions for jv_router
// ============================================================================

module jv_router_chk
  import jv_router_pkg::*;
#(
    parameter  int unsigned        MESH_COLS = 4,
    parameter  int unsigned        MESH_ROWS = 4,
    parameter  logic [N_PORTS-1:0] PORT_EN   = PORTS_ALL,
    parameter  int unsigned        PAYLOAD_W = jv_pkg::REQ_PL_W,
    parameter  bit                 RESPONSE  = 1'b0,
    parameter  int unsigned        DEPTH     = LINK_DEPTH,
    localparam int unsigned N_VC      = jv_pkg::N_VC,
    localparam int unsigned CREDIT_W  =
        $clog2(((DEPTH > jv_pkg::VC_DEPTH) ? DEPTH : jv_pkg::VC_DEPTH) + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [jv_pkg::COORD_W-1:0] x_i,
    input logic [jv_pkg::COORD_W-1:0] y_i,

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
    input logic          [PAYLOAD_W-1:0]         in_payload [N_PORTS],
    input logic          [PAYLOAD_W-1:0]         out_payload[N_PORTS],

    input logic [N_PORTS-1:0][  N_VC-1:0]               cand_valid,
    input logic [N_PORTS-1:0][  N_VC-1:0][  PORT_W-1:0] cand_port,
    input logic [N_PORTS-1:0]                           grant,
    input logic [N_PORTS-1:0]                           grant_vc,
    input logic [N_PORTS-1:0]                           xbar_valid_q,
    input logic [N_PORTS-1:0]                           xbar_vc_q,
    input logic [N_PORTS-1:0][  N_VC-1:0]               cand_head,
    input logic [N_PORTS-1:0][  N_VC-1:0]               cand_tail,
    input logic [N_PORTS-1:0]                           in_pick_vc,
    input logic [N_PORTS-1:0]                           out_grant_valid,
    input logic [N_PORTS-1:0][PORT_W-1:0]               out_grant_idx,
    input logic [N_PORTS-1:0][  N_VC-1:0]               consume,
    input logic [N_PORTS-1:0]                           out_vc_pick,
    input logic [N_PORTS-1:0][  N_VC-1:0][CREDIT_W-1:0] credit_cnt_q,
    input logic [N_PORTS-1:0][  N_VC-1:0]               vc_owned_q,
    input logic [N_PORTS-1:0][  N_VC-1:0][  PORT_W-1:0] vc_owner_q
);

  localparam int unsigned VC_DEPTH = jv_pkg::VC_DEPTH;
  localparam int unsigned N_NODES = MESH_COLS * MESH_ROWS;

  // Position from the straps. The route model is the elaboration-time
  // function of the router package, evaluated at run time.
  int unsigned X;
  int unsigned Y;
  logic [N_PORTS-1:0] neighbour;

  assign X         = int'(x_i);
  assign Y         = int'(y_i);
  assign neighbour = port_enable(MESH_COLS, MESH_ROWS, X, Y);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  a_straps_in_mesh :
  assert property ((X < MESH_COLS) && (Y < MESH_ROWS))
  else $error("router(%0d,%0d): position outside the mesh", X, Y);

  a_ports_cover_neighbours :
  assert property ((neighbour & ~PORT_EN) == '0)
  else $error("router(%0d,%0d): a port with a neighbour is not built", X, Y);

  for (genvar port = 0; port < N_PORTS; port++) begin : g_port
    if (PORT_EN[port]) begin : g_on
      // ======================================================================
      // Link rules on both directions
      // ======================================================================
      jv_link_chk #(
          .KIND    ("router input"),
          .DEPTH   (DEPTH),
          .RESPONSE(RESPONSE)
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
          .KIND    ("router output"),
          .DEPTH   ((port == PORT_LOCAL) ? jv_pkg::VC_DEPTH : DEPTH),
          .RESPONSE(RESPONSE)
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

      assign in_route = (32'(in_dst[port].node) < N_NODES)
                      ? xy_route(MESH_COLS, X, Y, 32'(in_dst[port].node)) : PORT_LOCAL;

      // A port built at the mesh edge must stay silent
      a_no_exit :
      assert property (!neighbour[port] |-> !out_valid[port] && !in_valid[port])
      else $error("router(%0d,%0d): traffic on edge port %0d", X, Y, port);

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
        assert property (
          credit_cnt_q[port][vc] <= CREDIT_W'((port == PORT_LOCAL) ? VC_DEPTH : DEPTH))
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
      logic              grant_out_vc;

      assign winner       = out_grant_idx[port];
      assign winner_vc    = in_pick_vc[winner];
      assign winner_head  = cand_head[winner][winner_vc];
      assign winner_tail  = cand_tail[winner][winner_vc];
      assign grant_out_vc = out_vc_pick[port];

      a_head_claims_free_vc :
      assert property (out_grant_valid[port] && winner_head |-> !vc_owned_q[port][grant_out_vc])
      else $error("router(%0d,%0d): head granted an owned output VC", X, Y);

      a_body_follows_owner :
      assert property (
        out_grant_valid[port] && !winner_head |->
            vc_owned_q[port][grant_out_vc] && (vc_owner_q[port][grant_out_vc] == winner))
      else $error("router(%0d,%0d): body flit granted to a VC it does not own", X, Y);

      if (RESPONSE) begin : g_lowest
        a_head_lowest_vc :
        assert property (
          out_grant_valid[port] && winner_head && (grant_out_vc != 1'b0) |->
              vc_owned_q[port][0] || ((credit_cnt_q[port][0] == '0) && !out_credit[port][0]))
        else $error("router(%0d,%0d): head passed over a free VC 0 with a credit", X, Y);
      end else begin : g_fixed
        a_request_vc_fixed :
        assert property (out_grant_valid[port] |-> (grant_out_vc == winner_vc))
        else $error("router(%0d,%0d): request packet moved to another VC", X, Y);
      end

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
        grant_vc_q   <= {grant_vc_q[0], grant_out_vc};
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

  // ==========================================================================
  // Flit order, integrity and count
  // ==========================================================================
  // A model of every input VC buffer holds the flits in arrival order. The
  // flit taken from a VC must be its oldest, and the output link must carry
  // it unchanged two cycles later.
  localparam int unsigned MODEL_DEPTH = ((DEPTH > VC_DEPTH) ? DEPTH : VC_DEPTH) + 1;

  typedef struct packed {
    logic                 head;
    logic                 tail;
    jv_pkg::dest_t        dst;
    logic [PAYLOAD_W-1:0] payload;
  } flit_t;

  flit_t                      model_q   [N_PORTS][N_VC][MODEL_DEPTH];
  int unsigned                model_rd_q[N_PORTS][N_VC];
  int unsigned                model_cnt_q[N_PORTS][N_VC];
  flit_t                      arriving  [N_PORTS];
  flit_t                      front     [N_PORTS][N_VC];
  logic [N_PORTS-1:0][N_VC-1:0] taken;
  logic [N_PORTS-1:0][N_VC-1:0] hit;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_model
    assign arriving[port] = '{
            head: in_head[port],
            tail: in_tail[port],
            dst: in_dst[port],
            payload: in_payload[port]
        };

    for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
      assign hit[port][vc]   = in_valid[port] && (in_vc[port] == 1'(vc));
      assign taken[port][vc] = grant[port] && (grant_vc[port] == 1'(vc));
      assign front[port][vc] = (model_cnt_q[port][vc] == 0) ? arriving[port]
                             : model_q[port][vc][model_rd_q[port][vc]];

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          model_rd_q[port][vc]  <= 0;
          model_cnt_q[port][vc] <= 0;
        end else begin
          if (hit[port][vc] && !(taken[port][vc] && (model_cnt_q[port][vc] == 0))) begin
            model_q[port][vc][(model_rd_q[port][vc] + model_cnt_q[port][vc]) % MODEL_DEPTH]
                <= arriving[port];
          end
          if (taken[port][vc] && (model_cnt_q[port][vc] != 0)) begin
            model_rd_q[port][vc] <= (model_rd_q[port][vc] + 1) % MODEL_DEPTH;
          end
          model_cnt_q[port][vc] <= model_cnt_q[port][vc] + int'(hit[port][vc])
                                   - int'(taken[port][vc]);
        end
      end

      if (PORT_EN[port]) begin : g_on
        a_buffer_bound :
        assert property (model_cnt_q[port][vc] <= DEPTH)
        else $error("router(%0d,%0d): input %0d VC %0d holds more than %0d flits", X, Y,
                    port, vc, DEPTH);

        a_buffer_matches :
        assert property (cand_valid[port][vc] == ((model_cnt_q[port][vc] != 0) || hit[port][vc]))
        else $error("router(%0d,%0d): input %0d VC %0d lost or invented a flit", X, Y, port, vc);

        a_take_oldest :
        assert property (
          taken[port][vc] |->
              cand_valid[port][vc] && (cand_head[port][vc] == front[port][vc].head) &&
              (cand_tail[port][vc] == front[port][vc].tail))
        else $error("router(%0d,%0d): input %0d VC %0d sent a flit out of order", X, Y, port, vc);
      end
    end
  end

  // Taken flits by output, checked on the link two cycles later
  flit_t      expect_q [N_PORTS][2];
  logic [1:0] expect_vc_q [N_PORTS];

  for (genvar out = 0; out < N_PORTS; out++) begin : g_expect
    if (PORT_EN[out]) begin : g_on
      logic [PORT_W-1:0] winner;
      logic              winner_vc;

      assign winner    = out_grant_idx[out];
      assign winner_vc = in_pick_vc[winner];

      always_ff @(posedge clk_i) begin
        expect_q[out][0]    <= front[winner][winner_vc];
        expect_q[out][1]    <= expect_q[out][0];
        expect_vc_q[out][0] <= out_vc_pick[out];
        expect_vc_q[out][1] <= expect_vc_q[out][0];
      end

      a_flit_intact :
      assert property (
        out_valid[out] |->
            (out_payload[out] == expect_q[out][1].payload) && (out_dst[out] == expect_q[out][1].dst)
            && (out_vc[out] == expect_vc_q[out][1]))
      else $error("router(%0d,%0d): output %0d flit differs from the flit taken", X, Y, out);
    end
  end

  // Progress: a head that has an output VC it may take is granted within
  // PROGRESS_BOUND cycles while it stays so. On the request network that is
  // its own VC, free and with a credit. On the response network it is either
  // VC, free and with a credit. The bound is the one the formal progress run
  // checks at the 2x2 corner.
  localparam int unsigned PROGRESS_BOUND = 8;

  function automatic logic vc_open(int unsigned out, int unsigned vc);
    return !vc_owned_q[out][vc] && ((credit_cnt_q[out][vc] != '0) || out_credit[out][vc]);
  endfunction

  for (genvar port = 0; port < N_PORTS; port++) begin : g_progress
    for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
      if (PORT_EN[port]) begin : g_on
        logic [PORT_W-1:0] target;
        logic              ready_head;
        int unsigned       wait_q;

        assign target     = cand_port[port][vc];
        if (RESPONSE) begin : g_any_vc
          assign ready_head = cand_valid[port][vc] && cand_head[port][vc] &&
              (vc_open(target, 0) || vc_open(target, 1));
        end else begin : g_fixed_vc
          assign ready_head = cand_valid[port][vc] && cand_head[port][vc] && vc_open(target, vc);
        end

        always_ff @(posedge clk_i) begin
          if (!rst_ni || !ready_head || taken[port][vc]) begin
            wait_q <= 0;
          end else begin
            wait_q <= wait_q + 1;
          end
        end

        a_progress :
        assert property (wait_q < PROGRESS_BOUND)
        else $error("router(%0d,%0d): head on input %0d VC %0d waited %0d cycles", X, Y, port, vc,
                    wait_q);
      end
    end
  end

  // Flits in minus flits out equals flits buffered or in the switch
  int vc_held_q[N_VC];
  int vc_stored[N_VC];
  int vc_arrived[N_VC];
  int vc_left[N_VC];

  always_comb begin
    for (int v = 0; v < N_VC; v++) begin
      vc_stored[v]  = 0;
      vc_arrived[v] = 0;
      vc_left[v]    = 0;
      for (int port = 0; port < N_PORTS; port++) begin
        if (PORT_EN[port]) begin
          vc_stored[v] += int'(model_cnt_q[port][v]);
        end
        vc_stored[v]  += int'(xbar_valid_q[port] && (xbar_vc_q[port] == 1'(v)));
        vc_stored[v]  += int'(out_valid[port] && (out_vc[port] == 1'(v)));
        vc_arrived[v] += int'(in_valid[port] && (in_vc[port] == 1'(v)));
        vc_left[v]    += int'(out_valid[port] && (out_vc[port] == 1'(v)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < N_VC; v++) begin
      if (!rst_ni) begin
        vc_held_q[v] <= 0;
      end else begin
        vc_held_q[v] <= vc_held_q[v] + vc_arrived[v] - vc_left[v];
      end
    end
  end

  // Response flits may change VC, so only their total is kept
  if (RESPONSE) begin : g_count_total
    a_flits_conserved :
    assert property (vc_held_q[0] + vc_held_q[1] == vc_stored[0] + vc_stored[1])
    else $error("router(%0d,%0d): holds %0d flits, buffers and switch %0d", X, Y,
                vc_held_q[0] + vc_held_q[1], vc_stored[0] + vc_stored[1]);
  end else begin : g_count
    for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
      a_flits_conserved :
      assert property (vc_held_q[vc] == vc_stored[vc])
      else $error("router(%0d,%0d): VC %0d holds %0d flits, buffers and switch %0d", X, Y, vc,
                  vc_held_q[vc], vc_stored[vc]);
    end
  end

endmodule

bind jv_router jv_router_chk #(
    .MESH_COLS(MESH_COLS),
    .MESH_ROWS(MESH_ROWS),
    .PORT_EN  (PORT_EN),
    .PAYLOAD_W(PAYLOAD_W),
    .RESPONSE (RESPONSE),
    .DEPTH    (DEPTH)
) u_router_chk (.*);
