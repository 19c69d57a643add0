// ============================================================================
// tb_mesh_array.sv : Routers, stops and endpoint models of one mesh
// ============================================================================

module tb_mesh_array
  import jv_router_pkg::*;
  import tb_mesh_pkg::*;
#(
    parameter int unsigned COLS = 4,
    parameter int unsigned ROWS = 4,
    parameter int unsigned RSP_DEPTH = jv_router_pkg::RSP_DEPTH
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output bit   done_o
);

  localparam int unsigned NODES = COLS * ROWS;
  localparam int unsigned LINKS = NODES * N_PORTS;
  localparam int unsigned REQ_W = jv_pkg::REQ_PL_W;
  localparam int unsigned RSP_W = jv_pkg::RSP_PL_W;
  localparam int unsigned N_VC = jv_pkg::N_VC;

  // ==========================================================================
  // Links
  // ==========================================================================
  // Router links are numbered node * N_PORTS + port, seen from the router.
  jv_link_if #(.PAYLOAD_W(REQ_W)) req_in[LINKS] ();
  jv_link_if #(.PAYLOAD_W(REQ_W)) req_out[LINKS] ();
  jv_link_if #(.PAYLOAD_W(RSP_W)) rsp_in[LINKS] ();
  jv_link_if #(.PAYLOAD_W(RSP_W)) rsp_out[LINKS] ();

  jv_link_if #(.PAYLOAD_W(REQ_W)) tile_req[NODES] ();
  jv_link_if #(.PAYLOAD_W(RSP_W)) tile_rsp[NODES] ();
  jv_link_if #(.PAYLOAD_W(REQ_W)) bank_req[NODES] ();
  jv_link_if #(.PAYLOAD_W(RSP_W)) bank_rsp[NODES] ();
  jv_link_if #(.PAYLOAD_W(REQ_W)) sys_req_in[NODES] ();
  jv_link_if #(.PAYLOAD_W(REQ_W)) sys_req_out[NODES] ();
  jv_link_if #(.PAYLOAD_W(RSP_W)) sys_rsp_in[NODES] ();
  jv_link_if #(.PAYLOAD_W(RSP_W)) sys_rsp_out[NODES] ();
  jv_link_if #(.PAYLOAD_W(REQ_W)) sync_req[NODES] ();
  jv_link_if #(.PAYLOAD_W(RSP_W)) sync_rsp[NODES] ();

  logic [NODES-1:0] tile_rst;
  logic [NODES-1:0] tile_iso;
  logic [NODES-1:0] tile_src_rst;

  // Credits the stop holds toward each tile, summed over both VCs
  int               tile_credits   [NODES];
  logic [NODES-1:0] tile_req_valid;

  // ==========================================================================
  // Nodes
  // ==========================================================================
  for (genvar node = 0; node < NODES; node++) begin : g_node
    localparam int unsigned X = node % COLS;
    localparam int unsigned Y = node / COLS;
    localparam int unsigned BASE = node * N_PORTS;

    // Router ports of the node classes: corners of the system port and the
    // sync unit drop their edge ports, every other node keeps all five
    localparam logic [N_PORTS-1:0] ROUTER_PORTS =
        (node == 0)         ? PORTS_FIRST :
        (node == NODES - 1) ? PORTS_LAST  : PORTS_ALL;

    jv_router #(
        .MESH_COLS(COLS),
        .MESH_ROWS(ROWS),
        .PORT_EN  (ROUTER_PORTS),
        .PAYLOAD_W(REQ_W)
    ) u_req_router (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .x_i    (jv_pkg::COORD_W'(X)),
        .y_i    (jv_pkg::COORD_W'(Y)),
        .local_i(req_in[BASE+PORT_LOCAL]),
        .local_o(req_out[BASE+PORT_LOCAL]),
        .north_i(req_in[BASE+PORT_NORTH]),
        .north_o(req_out[BASE+PORT_NORTH]),
        .south_i(req_in[BASE+PORT_SOUTH]),
        .south_o(req_out[BASE+PORT_SOUTH]),
        .east_i (req_in[BASE+PORT_EAST]),
        .east_o (req_out[BASE+PORT_EAST]),
        .west_i (req_in[BASE+PORT_WEST]),
        .west_o (req_out[BASE+PORT_WEST])
    );

    jv_router #(
        .MESH_COLS(COLS),
        .MESH_ROWS(ROWS),
        .PORT_EN  (ROUTER_PORTS),
        .PAYLOAD_W(RSP_W),
        .RESPONSE (1'b1),
        .DEPTH    (RSP_DEPTH)
    ) u_rsp_router (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .x_i    (jv_pkg::COORD_W'(X)),
        .y_i    (jv_pkg::COORD_W'(Y)),
        .local_i(rsp_in[BASE+PORT_LOCAL]),
        .local_o(rsp_out[BASE+PORT_LOCAL]),
        .north_i(rsp_in[BASE+PORT_NORTH]),
        .north_o(rsp_out[BASE+PORT_NORTH]),
        .south_i(rsp_in[BASE+PORT_SOUTH]),
        .south_o(rsp_out[BASE+PORT_SOUTH]),
        .east_i (rsp_in[BASE+PORT_EAST]),
        .east_o (rsp_out[BASE+PORT_EAST]),
        .west_i (rsp_in[BASE+PORT_WEST]),
        .west_o (rsp_out[BASE+PORT_WEST])
    );

    // Neighbour links, edges tied off
    for (genvar port = 1; port < N_PORTS; port++) begin : g_port
      localparam bit HAS_NEIGHBOUR =
          (port == PORT_NORTH) ? (Y > 0) :
          (port == PORT_SOUTH) ? (Y + 1 < ROWS) :
          (port == PORT_EAST)  ? (X + 1 < COLS) : (X > 0);
      localparam int NEIGHBOUR =
          (port == PORT_NORTH) ? int'(node) - int'(COLS) :
          (port == PORT_SOUTH) ? int'(node) + int'(COLS) :
          (port == PORT_EAST)  ? int'(node) + 1 : int'(node) - 1;
      localparam int OPPOSITE =
          (port == PORT_NORTH) ? PORT_SOUTH :
          (port == PORT_SOUTH) ? PORT_NORTH :
          (port == PORT_EAST)  ? PORT_WEST : PORT_EAST;

      if (HAS_NEIGHBOUR) begin : g_link
        tb_link_wire u_req_wire (
            .from_link(req_out[NEIGHBOUR*N_PORTS+OPPOSITE]),
            .to_link  (req_in[BASE+port])
        );
        tb_link_wire u_rsp_wire (
            .from_link(rsp_out[NEIGHBOUR*N_PORTS+OPPOSITE]),
            .to_link  (rsp_in[BASE+port])
        );
      end else begin : g_edge
        tb_link_tie_tx u_req_in_tie (.link(req_in[BASE+port]));
        tb_link_tie_rx u_req_out_tie (.link(req_out[BASE+port]));
        tb_link_tie_tx u_rsp_in_tie (.link(rsp_in[BASE+port]));
        tb_link_tie_rx u_rsp_out_tie (.link(rsp_out[BASE+port]));
      end
    end

    jv_mesh_stop #(
        .HAS_SYS  (node == 0),
        .HAS_SYNC (node == NODES - 1),
        .RSP_DEPTH(RSP_DEPTH)
    ) u_stop (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .node_i      (jv_pkg::NODE_W'(node)),
        .tile_rst_i  (tile_rst[node]),
        .tile_iso_i  (tile_iso[node]),
        .req_inject_o(req_in[BASE+PORT_LOCAL]),
        .req_eject_i (req_out[BASE+PORT_LOCAL]),
        .rsp_inject_o(rsp_in[BASE+PORT_LOCAL]),
        .rsp_eject_i (rsp_out[BASE+PORT_LOCAL]),
        .tile_req_i  (tile_req[node]),
        .tile_rsp_o  (tile_rsp[node]),
        .bank_req_o  (bank_req[node]),
        .bank_rsp_i  (bank_rsp[node]),
        .sys_req_i   (sys_req_in[node]),
        .sys_req_o   (sys_req_out[node]),
        .sys_rsp_i   (sys_rsp_in[node]),
        .sys_rsp_o   (sys_rsp_out[node]),
        .sync_req_o  (sync_req[node]),
        .sync_rsp_i  (sync_rsp[node])
    );

    assign tile_credits[node] = int'(u_stop.u_rsp_eject.credit_cnt_q[0][0]) +
                                int'(u_stop.u_rsp_eject.credit_cnt_q[0][1]);
    assign tile_req_valid[node] = tile_req[node].valid;

    // Tile: requests out, responses in
    tb_ep_src #(
        .COLS     (COLS),
        .NODES    (NODES),
        .NET      (NET_REQ),
        .PAYLOAD_W(REQ_W)
    ) u_tile_src (
        .clk_i       (clk_i),
        .array_rst_ni(rst_ni),
        .rst_ni      (rst_ni && !tile_src_rst[node]),
        .id_i        (node),
        .link        (tile_req[node])
    );

    tb_ep_sink #(
        .COLS     (COLS),
        .NODES    (NODES),
        .NET      (NET_RSP),
        .PAYLOAD_W(RSP_W)
    ) u_tile_sink (
        .clk_i       (clk_i),
        .array_rst_ni(rst_ni),
        .rst_ni      (rst_ni && !tile_rst[node]),
        .id_i        (node),
        .link        (tile_rsp[node])
    );

    // Bank: requests in, responses out
    tb_ep_sink #(
        .COLS     (COLS),
        .NODES    (NODES),
        .NET      (NET_REQ),
        .PAYLOAD_W(REQ_W)
    ) u_bank_sink (
        .clk_i       (clk_i),
        .array_rst_ni(rst_ni),
        .rst_ni      (rst_ni),
        .id_i        (node),
        .link        (bank_req[node])
    );

    tb_ep_src #(
        .COLS     (COLS),
        .NODES    (NODES),
        .NET      (NET_RSP),
        .PAYLOAD_W(RSP_W)
    ) u_bank_src (
        .clk_i       (clk_i),
        .array_rst_ni(rst_ni),
        .rst_ni      (rst_ni),
        .id_i        (node),
        .link        (bank_rsp[node])
    );

    // System port at node 0, all four directions
    if (node == 0) begin : g_sys
      tb_ep_src #(
          .COLS     (COLS),
          .NODES    (NODES),
          .NET      (NET_REQ),
          .PAYLOAD_W(REQ_W)
      ) u_req_src (
          .clk_i       (clk_i),
          .array_rst_ni(rst_ni),
          .rst_ni      (rst_ni),
          .id_i        (NODES),
          .link        (sys_req_in[node])
      );

      tb_ep_sink #(
          .COLS     (COLS),
          .NODES    (NODES),
          .NET      (NET_REQ),
          .PAYLOAD_W(REQ_W)
      ) u_req_sink (
          .clk_i       (clk_i),
          .array_rst_ni(rst_ni),
          .rst_ni      (rst_ni),
          .id_i        (NODES),
          .link        (sys_req_out[node])
      );

      tb_ep_src #(
          .COLS     (COLS),
          .NODES    (NODES),
          .NET      (NET_RSP),
          .PAYLOAD_W(RSP_W)
      ) u_rsp_src (
          .clk_i       (clk_i),
          .array_rst_ni(rst_ni),
          .rst_ni      (rst_ni),
          .id_i        (NODES),
          .link        (sys_rsp_in[node])
      );

      tb_ep_sink #(
          .COLS     (COLS),
          .NODES    (NODES),
          .NET      (NET_RSP),
          .PAYLOAD_W(RSP_W)
      ) u_rsp_sink (
          .clk_i       (clk_i),
          .array_rst_ni(rst_ni),
          .rst_ni      (rst_ni),
          .id_i        (NODES),
          .link        (sys_rsp_out[node])
      );
    end else begin : g_no_sys
      tb_link_tie_tx u_req_in_tie (.link(sys_req_in[node]));
      tb_link_tie_rx u_req_out_tie (.link(sys_req_out[node]));
      tb_link_tie_tx u_rsp_in_tie (.link(sys_rsp_in[node]));
      tb_link_tie_rx u_rsp_out_tie (.link(sys_rsp_out[node]));
    end

    // Sync unit at the last node: requests in, responses out
    if (node == NODES - 1) begin : g_sync
      tb_ep_sink #(
          .COLS     (COLS),
          .NODES    (NODES),
          .NET      (NET_REQ),
          .PAYLOAD_W(REQ_W)
      ) u_req_sink (
          .clk_i       (clk_i),
          .array_rst_ni(rst_ni),
          .rst_ni      (rst_ni),
          .id_i        (NODES + 1),
          .link        (sync_req[node])
      );

      tb_ep_src #(
          .COLS     (COLS),
          .NODES    (NODES),
          .NET      (NET_RSP),
          .PAYLOAD_W(RSP_W)
      ) u_rsp_src (
          .clk_i       (clk_i),
          .array_rst_ni(rst_ni),
          .rst_ni      (rst_ni),
          .id_i        (NODES + 1),
          .link        (sync_rsp[node])
      );
    end else begin : g_no_sync
      tb_link_tie_rx u_req_out_tie (.link(sync_req[node]));
      tb_link_tie_tx u_rsp_in_tie (.link(sync_rsp[node]));
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int hops(int node_a, int node_b);
    int dx;
    int dy;
    dx = node_a % COLS - node_b % COLS;
    dy = node_a / COLS - node_b / COLS;
    return ((dx < 0) ? -dx : dx) + ((dy < 0) ? -dy : dy);
  endfunction

  task automatic wait_received(int net, int src, int dst, int count, int limit);
    int waited;
    waited = 0;
    while (received[net][src][dst] < count) begin
      @(posedge clk_i);
      waited++;
      if (waited > limit) begin
        $fatal(1, "%0dx%0d: net %0d packet %0d -> %0d not delivered in %0d cycles", COLS, ROWS,
               net, src, dst, limit);
      end
    end
  endtask

  function automatic int total(int net, bit want_received);
    int sum;
    sum = 0;
    for (int s = 0; s < MAX_EP; s++) begin
      for (int d = 0; d < MAX_EP; d++) begin
        sum += want_received ? received[net][s][d] : sent[net][s][d];
      end
    end
    return sum;
  endfunction

  function automatic int pending_commands();
    int sum;
    sum = 0;
    for (int net = 0; net < 2; net++) begin
      for (int s = 0; s < MAX_EP; s++) begin
        sum += cmd_count[net][s];
      end
    end
    return sum;
  endfunction

  // Waits until every command is out and every packet sent has arrived
  task automatic drain(string phase);
    do begin
      @(posedge clk_i);
    end while (pending_commands() != 0 || total(
        NET_REQ, 0
    ) != total(
        NET_REQ, 1
    ) || total(
        NET_RSP, 0
    ) != total(
        NET_RSP, 1
    ));
    for (int net = 0; net < 2; net++) begin
      for (int s = 0; s < MAX_EP; s++) begin
        for (int d = 0; d < MAX_EP; d++) begin
          if (sent[net][s][d] != received[net][s][d]) begin
            $fatal(1, "%s: net %0d %0d -> %0d sent %0d received %0d", phase, net, s, d,
                   sent[net][s][d], received[net][s][d]);
          end
        end
      end
    end
    repeat (16) @(posedge clk_i);
    $display("%0dx%0d %s: %0d requests and %0d responses delivered", COLS, ROWS, phase, total(
             NET_REQ, 1), total(NET_RSP, 1));
  endtask

  // ==========================================================================
  // Unloaded latency between every pair of endpoints
  // ==========================================================================
  int  overhead;
  real worst_hop;
  int  pairs_measured;

  task automatic pairs(int net);
    for (int s = 0; s < source_count(net, NODES); s++) begin
      for (int d = 0; d < dest_count(net, NODES); d++) begin
        int     prior;
        int     distance;
        longint latency;
        if (!pair_exists(net, s, d, NODES)) begin
          continue;
        end
        prior = received[net][s][d];
        cmd_dst[net][s] = d;
        cmd_len[net][s] = 1;
        cmd_count[net][s] = 1;
        wait_received(net, s, d, prior + 1, 200);
        latency  = head_arrived[net][d] - head_sent[net][s];
        distance = hops(source_node(s, NODES), dest_node(d, NODES));
        pairs_measured++;
        if (overhead < 0 && distance == 0) begin
          overhead = int'(latency);
        end
        if (distance > 0) begin
          real per_hop;
          per_hop = real'(latency - overhead) / real'(distance);
          if (per_hop > worst_hop) worst_hop = per_hop;
        end
        if (overhead >= 0 && latency > overhead + 2 * distance) begin
          $fatal(1,
                 "%0dx%0d: net %0d %0d -> %0d took %0d cycles over %0d hops, more than two per hop",
                 COLS, ROWS, net, s, d, latency, distance);
        end
        if (distance == 0 && latency != overhead) begin
          $fatal(1, "%0dx%0d: net %0d %0d -> %0d local latency %0d, others %0d", COLS, ROWS, net,
                 s, d, latency, overhead);
        end
        repeat (2) @(posedge clk_i);
      end
    end
  endtask

  task automatic test_pairs();
    overhead       = -1;
    worst_hop      = 0.0;
    pairs_measured = 0;
    // The first pair of each network is node-local, so the overhead is known
    // prior any multi-hop pair is judged
    fork
      pairs(NET_REQ);
      pairs(NET_RSP);
    join
    $display(
        "%0dx%0d unloaded latency: %0d pairs, %0d cycles at zero hops, %0.2f cycles per hop (worst)",
        COLS, ROWS, pairs_measured, overhead, worst_hop);
    if (worst_hop > 2.0 || overhead < 0) begin
      $fatal(1, "hop latency above two cycles");
    end
    drain("pairs");
  endtask

  // One source streams long packets to the farthest endpoint
  task automatic stream(int net, int src, int dst, int len, int packets);
    int     flits;
    longint span;
    flits_in[net][dst]   = 0;
    first_flit[net][dst] = -1;
    cmd_dst[net][src]    = dst;
    cmd_len[net][src]    = len;
    cmd_gap[net][src]    = 0;
    cmd_vc[net][src]     = 0;
    cmd_count[net][src]  = packets;
    drain($sformatf("stream net %0d", net));
    flits = flits_in[net][dst];
    span  = last_flit[net][dst] - first_flit[net][dst] + 1;
    $display(
        "%0dx%0d stream net %0d, %0d -> %0d over %0d hops: %0d flits in %0d cycles (%0.3f per cycle)",
        COLS, ROWS, net, src, dst, hops(source_node(src, NODES), dest_node(dst, NODES)), flits,
        span, real'(flits) / real'(span));
    if (flits != len * packets || span != flits) begin
      $fatal(1, "stream below one flit per cycle");
    end
    cmd_vc[net][src] = -1;
  endtask

  // ==========================================================================
  // Random traffic, every source to random destinations
  // ==========================================================================
  task automatic random_traffic(int packets, int max_gap, int max_delay, int skip_tile);
    for (int net = 0; net < 2; net++) begin
      for (int d = 0; d < dest_count(net, NODES); d++) begin
        sink_delay[net][d] = $urandom_range(max_delay);
      end
      for (int s = 0; s < source_count(net, NODES); s++) begin
        cmd_dst[net][s]   = -1;
        cmd_len[net][s]   = 0;
        cmd_gap[net][s]   = $urandom_range(max_gap);
        cmd_count[net][s] = packets;
      end
    end
    // Responses to a tile being reset are held back
    if (skip_tile >= 0) begin
      for (int s = 0; s < source_count(NET_RSP, NODES); s++) begin
        cmd_count[NET_RSP][s] = 0;
      end
    end
    drain("random traffic");
  endtask

  // ==========================================================================
  // Tile reset: credits toward the tile are reloaded
  // ==========================================================================
  // The tile's sink holds every credit, so that the stop runs out on both
  // VCs. After the tile reset the stop must deliver four flits per VC again.
  // Responses go one at a time, because the response router picks the VC. A
  // response that finds the tile's VC full waits in the stop, and once the
  // stop's buffer of that VC is full the router turns to the other VC.
  task automatic fill_tile(int tile, int bank);
    int sent_one;
    sink_hold[NET_RSP][tile] = 1'b1;
    sent_one = 0;
    while (tile_credits[tile] != 0) begin
      if (sent_one == 4 * jv_pkg::VC_DEPTH) begin
        $fatal(1, "tile reset: stop still holds %0d credits for tile %0d after %0d responses",
               tile_credits[tile], tile, sent_one);
      end
      cmd_dst[NET_RSP][bank]   = tile;
      cmd_len[NET_RSP][bank]   = 1;
      cmd_count[NET_RSP][bank] = 1;
      sent_one++;
      repeat (24) @(posedge clk_i);
    end
    repeat (4) @(posedge clk_i);
    if (tile_credits[tile] != 0) begin
      $fatal(1, "tile reset: stop still holds %0d credits for tile %0d", tile_credits[tile], tile);
    end
  endtask

  task automatic tile_cycle(int tile, int bank, bit with_isolation);
    int prior_req;
    int prior_rsp;
    fill_tile(tile, bank);

    // One more response waits in the stop for a credit. It must not reach
    // the tile while the tile is isolated or in reset.
    prior_rsp = received[NET_RSP][bank][tile];
    if (with_isolation) begin
      cmd_dst[NET_RSP][bank]   = tile;
      cmd_len[NET_RSP][bank]   = 1;
      cmd_vc[NET_RSP][bank]    = 0;
      cmd_count[NET_RSP][bank] = 1;
      repeat (30) @(posedge clk_i);
      cmd_vc[NET_RSP][bank] = -1;
      if (received[NET_RSP][bank][tile] != prior_rsp) begin
        $fatal(1, "tile reset: response delivered to a tile without a credit");
      end
      tile_iso[tile] <= 1'b1;
      repeat (2) @(posedge clk_i);
    end
    tile_rst[tile]     <= 1'b1;
    tile_src_rst[tile] <= 1'b1;
    repeat (2) @(posedge clk_i);
    // Without isolation the tile's request waits in its source for the reset
    // to end. An isolated tile stays halted until isolation is released.
    prior_req = received[NET_REQ][tile][bank];
    cmd_dst[NET_REQ][tile] = bank;
    cmd_gap[NET_REQ][tile] = 0;
    cmd_len[NET_REQ][tile] = 2;
    if (!with_isolation) begin
      cmd_count[NET_REQ][tile] = 1;
    end
    repeat (14) @(posedge clk_i);
    tile_src_rst[tile] <= 1'b0;
    @(posedge clk_i);
    tile_rst[tile] <= 1'b0;
    #1;
    if (tile_credits[tile] != 2 * jv_pkg::VC_DEPTH) begin
      $fatal(1, "tile reset: %0d credits after reset, expected %0d", tile_credits[tile],
             2 * jv_pkg::VC_DEPTH);
    end
    if (!with_isolation && !tile_req_valid[tile]) begin
      $fatal(1, "tile reset: no request in the first cycle after reset");
    end
    if (with_isolation) begin
      repeat (3) @(posedge clk_i);
      tile_iso[tile] <= 1'b0;
      @(posedge clk_i);
      cmd_count[NET_REQ][tile] = 1;
      wait_received(NET_RSP, bank, tile, prior_rsp + 1, 100);
      sink_hold[NET_RSP][tile] = 1'b0;
      repeat (10) @(posedge clk_i);
    end
    wait_received(NET_REQ, tile, bank, prior_req + 1, 100);

    // A full set of credits again, with the sink still holding them
    fill_tile(tile, bank);
    sink_hold[NET_RSP][tile] = 1'b0;
    drain(with_isolation ? "tile power cycle" : "tile reset");
  endtask

  task automatic test_tile_reset();
    int tile;
    int bank;
    tile = (NODES > 4) ? 5 : 1;
    bank = NODES - 1;
    random_traffic(30, 40, 6, -1);
    tile_cycle(tile, bank, 1'b0);
    random_traffic(30, 40, 6, -1);
    tile_cycle(tile, bank, 1'b1);
    tile_cycle(0, bank, 1'b0);
    random_traffic(30, 20, 6, -1);
  endtask

  // ==========================================================================
  // Injection per VC at the stop
  // ==========================================================================
  // Tile 0 streams 5-flit writes to the system port while the port takes
  // nothing, so VC 1 backs up through the stop into the tile. The system
  // port's own bank reads on VC 0 must still get out of node 0.
  task automatic test_vc_interleave();
    int sys;
    int prior;
    int stalled;
    sys = NODES;
    sink_hold[NET_REQ][sys] = 1'b1;
    cmd_dst[NET_REQ][0]     = sys;
    cmd_len[NET_REQ][0]     = 5;
    cmd_gap[NET_REQ][0]     = 0;
    cmd_count[NET_REQ][0]   = 8;
    repeat (80) @(posedge clk_i);
    stalled = sent[NET_REQ][0][sys];
    if (stalled >= 8 || g_node[0].u_tile_src.credits[1] != 0) begin
      $fatal(1, "VC interleave: tile 0 writes not stalled on VC 1 (%0d sent, %0d credits)",
             stalled, g_node[0].u_tile_src.credits[1]);
    end

    for (int bank = 0; bank < NODES; bank += NODES / 4) begin
      prior = received[NET_REQ][sys][bank];
      cmd_dst[NET_REQ][sys]   = bank;
      cmd_len[NET_REQ][sys]   = 1;
      cmd_count[NET_REQ][sys] = 4;
      wait_received(NET_REQ, sys, bank, prior + 4, 100);
    end
    if (sent[NET_REQ][0][sys] != stalled) begin
      $fatal(1, "VC interleave: VC 1 moved while the system port held it");
    end

    sink_hold[NET_REQ][sys] = 1'b0;
    drain("VC interleave");
  endtask

  // ==========================================================================
  // Saturation: every tile a requester, every bank a responder
  // ==========================================================================
  // Delivered response flits per cycle against one flit per cycle per bank.
  // The figure is printed, not judged, because the bandwidth requirement is
  // set for the whole array. Every read must be answered exactly once by its
  // bank with its own tag.
  function automatic int open_reads();
    int sum;
    sum = 0;
    for (int tile = 0; tile < NODES; tile++) begin
      sum += sat_outstanding(tile);
    end
    return sum;
  endfunction

  task automatic test_saturation(int warmup, int window);
    int  waited;
    real peak;
    real rate;
    saturation = 1'b1;
    sat_issue  = 1'b1;
    repeat (warmup) @(posedge clk_i);

    sat_flits      = 0;
    sat_answers    = 0;
    sat_round_trip = 0;
    sat_occupancy  = 0;
    sat_window     = 1'b1;
    repeat (window) begin
      @(posedge clk_i);
      sat_occupancy += open_reads();
    end
    sat_window = 1'b0;
    sat_issue  = 1'b0;

    waited = 0;
    while (open_reads() != 0) begin
      @(posedge clk_i);
      waited++;
      if (waited > 4000) begin
        $fatal(1, "saturation: %0d reads not answered 4000 cycles after the last issue",
               open_reads());
      end
    end
    drain("saturation");
    if (sat_answers == 0) begin
      $fatal(1, "saturation: no read answered in the measured window");
    end

    peak = real'(NODES);
    rate = real'(sat_flits) / real'(window);
    $display("%0dx%0d saturation, response VC depth %0d: %0d cycles measured after %0d of warm-up",
             COLS, ROWS, RSP_DEPTH, window, warmup);
    $display("%0dx%0d saturation: %0.3f response flits per cycle of %0.1f peak, %0.1f%% of peak",
             COLS, ROWS, rate, peak, 100.0 * rate / peak);
    $display("%0dx%0d saturation: %0d reads answered, mean round trip %0.1f cycles, %0.2f reads open per tile",
             COLS, ROWS, sat_answers, real'(sat_round_trip) / real'(sat_answers),
             real'(sat_occupancy) / real'(window) / real'(NODES));
    saturation = 1'b0;
  endtask

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  initial begin
    string test;
    tile_rst     = '0;
    tile_iso     = '0;
    tile_src_rst = '0;
    done_o       = 1'b0;
    wait (start_i);
    void'($value$plusargs("test=%s", test));
    clear_counts();
    repeat (4) @(posedge clk_i);
    if (test.substr(0, 9) == "mesh_pairs") begin
      test_pairs();
      stream(NET_REQ, 0, NODES - 1, 5, 40);
      stream(NET_RSP, NODES - 1, 0, 4, 40);
      stream(NET_REQ, NODES, NODES + 1, 5, 20);
    end else if (test.substr(0, 10) == "mesh_random") begin
      random_traffic(NODES > 4 ? 80 : 200, 60, 8, -1);
      random_traffic(NODES > 4 ? 80 : 200, 0, 20, -1);
      random_traffic(NODES > 4 ? 80 : 200, 30, 0, -1);
    end else if (test.substr(0, 17) == "mesh_vc_interleave") begin
      test_vc_interleave();
    end else if (test.substr(0, 14) == "mesh_saturation") begin
      test_saturation(2000, 16000);
    end else if (test.substr(0, 14) == "mesh_tile_reset") begin
      test_tile_reset();
    end else begin
      $fatal(1, "unknown test %s", test);
    end
    done_o = 1'b1;
  end

endmodule
