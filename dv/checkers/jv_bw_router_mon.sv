// ============================================================================
// jv_bw_router_mon.sv : Router input VC occupancy from the links
// ============================================================================

module jv_bw_router_mon
  import jv_router_pkg::*;
#(
    parameter int unsigned        MESH_COLS = 4,
    parameter logic [N_PORTS-1:0] PORT_EN   = PORTS_ALL,
    parameter int unsigned        PAYLOAD_W = jv_pkg::REQ_PL_W
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [jv_pkg::COORD_W-1:0]         x_i,
    input logic [jv_pkg::COORD_W-1:0]         y_i,
    input logic [N_PORTS-1:0]                 in_valid,
    input logic [N_PORTS-1:0]                 in_vc,
    input logic [N_PORTS-1:0][jv_pkg::N_VC-1:0] in_credit
);

  import jv_bw_mon_pkg::*;

  localparam int unsigned N_VC    = jv_pkg::N_VC;
  localparam int unsigned NETWORK = (PAYLOAD_W == jv_pkg::RSP_PL_W) ? NET_RSP : NET_REQ;

  bit enabled;
  int held[N_PORTS][N_VC];

  initial enabled = $test$plusargs("bw_breakdown");

  // A flit is held from its arrival until the router returns its credit
  always @(posedge clk_i) begin
    if (enabled && !rst_ni) begin
      foreach (held[p, v]) held[p][v] = 0;
    end else if (enabled) begin
      int unsigned node;
      node = jv_pkg::node_id(x_i, y_i, MESH_COLS);
      router_seen[NETWORK][node] = 1'b1;
      for (int p = 0; p < int'(N_PORTS); p++) begin
        if (!PORT_EN[p]) continue;
        for (int v = 0; v < int'(N_VC); v++) begin
          if (in_valid[p] && in_vc[p] == v) held[p][v] += 1;
          if (in_credit[p][v]) held[p][v] -= 1;
          if (held[p][v] < 0) begin
            error($sformatf("router %0d port %0d vc %0d: credit with no flit held", node, p, v));
            held[p][v] = 0;
          end
        end
      end
      if (reads_open != 0) begin
        for (int v = 0; v < int'(N_VC); v++) begin
          int unsigned total;
          int unsigned single;
          total  = 0;
          single = 0;
          for (int p = 0; p < int'(N_PORTS); p++) begin
            total += held[p][v];
            if (held[p][v] > single) single = held[p][v];
          end
          router_vc[NETWORK][node][v] = sampled(router_vc[NETWORK][node][v], total, single);
        end
      end
    end
  end

endmodule

bind jv_router jv_bw_router_mon #(
    .MESH_COLS(MESH_COLS),
    .PORT_EN  (PORT_EN),
    .PAYLOAD_W(PAYLOAD_W)
) u_bw_router_mon (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .x_i      (x_i),
    .y_i      (y_i),
    .in_valid ({west_i.valid, east_i.valid, south_i.valid, north_i.valid, local_i.valid}),
    .in_vc    ({west_i.vc, east_i.vc, south_i.vc, north_i.vc, local_i.vc}),
    .in_credit({west_i.credit, east_i.credit, south_i.credit, north_i.credit, local_i.credit})
);
