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
