// ============================================================================
// jv_router_pkg.sv : Router port names and XY route tables
// ============================================================================

package jv_router_pkg;

  // ==========================================================================
  // Ports
  // ==========================================================================
  // North is toward y-1 and east toward x+1.
  localparam int unsigned N_PORTS = 5;
  localparam int unsigned PORT_W = 3;

  typedef enum logic [PORT_W-1:0] {
    PORT_LOCAL = 3'd0,
    PORT_NORTH = 3'd1,
    PORT_SOUTH = 3'd2,
    PORT_EAST  = 3'd3,
    PORT_WEST  = 3'd4
  } port_e;

  // ==========================================================================
  // Router link buffers
  // ==========================================================================
  // Flits a router input holds per VC, and so the credits of every sender
  // into a router input. A credit taken at the grant comes back three cycles
  // later (switch, link, grant and credit at the next router) and can be
  // spent in the cycle it arrives, so three keep a VC at one flit per cycle.
  // The router's local output feeds the stop, which keeps jv_pkg::VC_DEPTH.
  localparam int unsigned LINK_DEPTH = 3;

  // Response routers buffer four flits per VC, the longest response packet.
  localparam int unsigned RSP_DEPTH = 4;

  // A response packet is one flit or four (jv_pkg::rsp_flits). A head
  // without its tail set is therefore the first of four.
  localparam int unsigned RSP_LONG_FLITS = 4;

  // ==========================================================================
  // Elaboration-time helpers
  // ==========================================================================
  // Output port of dimension-order routing, X first, at router (x, y)
  function automatic port_e xy_route(int unsigned cols, int unsigned x, int unsigned y,
                                     int unsigned node);
    int unsigned node_x;
    int unsigned node_y;
    node_x = node % cols;
    node_y = node / cols;
    if (node_x > x) begin
      return PORT_EAST;
    end
    if (node_x < x) begin
      return PORT_WEST;
    end
    if (node_y > y) begin
      return PORT_SOUTH;
    end
    if (node_y < y) begin
      return PORT_NORTH;
    end
    return PORT_LOCAL;
  endfunction

  // Route of every node id. Ids past the mesh go to the local port, where
  // the stop discards them.
  function automatic logic [jv_pkg::MAX_NODES-1:0][PORT_W-1:0] route_table(
      int unsigned cols, int unsigned rows, int unsigned x, int unsigned y);
    logic [jv_pkg::MAX_NODES-1:0][PORT_W-1:0] table_out;
    for (int unsigned node = 0; node < jv_pkg::MAX_NODES; node++) begin
      if (node < cols * rows) begin
        table_out[node] = xy_route(cols, x, y, node);
      end else begin
        table_out[node] = PORT_LOCAL;
      end
    end
    return table_out;
  endfunction

  // ==========================================================================
  // Run-time route from coordinate straps
  // ==========================================================================
  // Column, row and presence of every node id, so a router with its own
  // coordinates on input pins needs no divider
  typedef struct packed {
    logic                       in_mesh;
    logic [jv_pkg::COORD_W-1:0] x;
    logic [jv_pkg::COORD_W-1:0] y;
  } place_t;

  function automatic place_t [jv_pkg::MAX_NODES-1:0] place_table(int unsigned cols,
                                                                 int unsigned rows);
    place_t [jv_pkg::MAX_NODES-1:0] table_out;
    for (int unsigned node = 0; node < jv_pkg::MAX_NODES; node++) begin
      table_out[node].in_mesh = (node < cols * rows);
      table_out[node].x       = jv_pkg::COORD_W'(node % cols);
      table_out[node].y       = jv_pkg::COORD_W'(node / cols);
    end
    return table_out;
  endfunction

  // Same decision as xy_route, on signals
  function automatic port_e xy_port(place_t dst, logic [jv_pkg::COORD_W-1:0] x,
                                    logic [jv_pkg::COORD_W-1:0] y);
    if (!dst.in_mesh) begin
      return PORT_LOCAL;
    end
    if (dst.x > x) begin
      return PORT_EAST;
    end
    if (dst.x < x) begin
      return PORT_WEST;
    end
    if (dst.y > y) begin
      return PORT_SOUTH;
    end
    if (dst.y < y) begin
      return PORT_NORTH;
    end
    return PORT_LOCAL;
  endfunction

  // Turns that XY routing can take. A flit from north or south never turns
  // east or west, and no flit leaves by the port it came in, except a local
  // flit for its own node.
  function automatic logic turn_allowed(int unsigned from_port, int unsigned to_port);
    if (from_port == 32'(PORT_LOCAL) || to_port == 32'(PORT_LOCAL)) begin
      return 1'b1;
    end
    if (from_port == to_port) begin
      return 1'b0;
    end
    if (from_port == 32'(PORT_NORTH) || from_port == 32'(PORT_SOUTH)) begin
      return (to_port == 32'(PORT_NORTH)) || (to_port == 32'(PORT_SOUTH));
    end
    return 1'b1;
  endfunction

  // Ports of the two corner node classes and of every other node
  localparam logic [N_PORTS-1:0] PORTS_ALL = 5'b11111;
  localparam logic [N_PORTS-1:0] PORTS_FIRST = 5'b01101;
  localparam logic [N_PORTS-1:0] PORTS_LAST = 5'b10011;

  // Ports that have a neighbour
  function automatic logic [N_PORTS-1:0] port_enable(int unsigned cols, int unsigned rows,
                                                     int unsigned x, int unsigned y);
    logic [N_PORTS-1:0] enable;
    enable             = '0;
    enable[PORT_LOCAL] = 1'b1;
    enable[PORT_NORTH] = (y > 0);
    enable[PORT_SOUTH] = (y + 1 < rows);
    enable[PORT_EAST]  = (x + 1 < cols);
    enable[PORT_WEST]  = (x > 0);
    return enable;
  endfunction

endpackage
