// ============================================================================
// jv_router.sv : Five-port two-VC mesh router
// ============================================================================

module jv_router
  import jv_router_pkg::*;
#(
    parameter int unsigned               MESH_COLS = 4,
    parameter int unsigned               MESH_ROWS = 4,
    parameter logic        [N_PORTS-1:0] PORT_EN   = PORTS_ALL,
    parameter int unsigned               PAYLOAD_W = jv_pkg::REQ_PL_W,
    // Response network: a head may take either output VC
    parameter bit                        RESPONSE  = 1'b0,
    // Flits per input VC, and the credits toward a neighbour router
    parameter int unsigned               DEPTH     = RESPONSE ? RSP_DEPTH : LINK_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Position straps
    input logic [jv_pkg::COORD_W-1:0] x_i,
    input logic [jv_pkg::COORD_W-1:0] y_i,

    jv_link_if.rx local_i,
    jv_link_if.tx local_o,
    jv_link_if.rx north_i,
    jv_link_if.tx north_o,
    jv_link_if.rx south_i,
    jv_link_if.tx south_o,
    jv_link_if.rx east_i,
    jv_link_if.tx east_o,
    jv_link_if.rx west_i,
    jv_link_if.tx west_o
);

  localparam int unsigned N_VC = jv_pkg::N_VC;
  localparam int unsigned VC_DEPTH = jv_pkg::VC_DEPTH;
  localparam int unsigned CREDIT_W = $clog2(((DEPTH > VC_DEPTH) ? DEPTH : VC_DEPTH) + 1);

  // ==========================================================================
  // Link signals by port
  // ==========================================================================
  logic          [  N_PORTS-1:0]           in_valid;
  logic          [  N_PORTS-1:0]           in_vc;
  logic          [  N_PORTS-1:0]           in_head;
  logic          [  N_PORTS-1:0]           in_tail;
  jv_pkg::dest_t                           in_dst     [N_PORTS];
  logic          [PAYLOAD_W-1:0]           in_payload [N_PORTS];
  logic          [  N_PORTS-1:0][N_VC-1:0] in_credit;

  logic          [  N_PORTS-1:0]           out_valid;
  logic          [  N_PORTS-1:0]           out_vc;
  logic          [  N_PORTS-1:0]           out_head;
  logic          [  N_PORTS-1:0]           out_tail;
  jv_pkg::dest_t                           out_dst    [N_PORTS];
  logic          [PAYLOAD_W-1:0]           out_payload[N_PORTS];
  logic          [  N_PORTS-1:0][N_VC-1:0] out_credit;

  // Local
  assign in_valid[PORT_LOCAL]   = local_i.valid;
  assign in_vc[PORT_LOCAL]      = local_i.vc;
  assign in_head[PORT_LOCAL]    = local_i.head;
  assign in_tail[PORT_LOCAL]    = local_i.tail;
  assign in_dst[PORT_LOCAL]     = local_i.dst;
  assign in_payload[PORT_LOCAL] = local_i.payload;
  assign local_i.credit         = in_credit[PORT_LOCAL];

  assign local_o.valid          = out_valid[PORT_LOCAL];
  assign local_o.vc             = out_vc[PORT_LOCAL];
  assign local_o.head           = out_head[PORT_LOCAL];
  assign local_o.tail           = out_tail[PORT_LOCAL];
  assign local_o.dst            = out_dst[PORT_LOCAL];
  assign local_o.payload        = out_payload[PORT_LOCAL];
  assign out_credit[PORT_LOCAL] = local_o.credit;

  // North
  assign in_valid[PORT_NORTH]   = north_i.valid;
  assign in_vc[PORT_NORTH]      = north_i.vc;
  assign in_head[PORT_NORTH]    = north_i.head;
  assign in_tail[PORT_NORTH]    = north_i.tail;
  assign in_dst[PORT_NORTH]     = north_i.dst;
  assign in_payload[PORT_NORTH] = north_i.payload;
  assign north_i.credit         = in_credit[PORT_NORTH];

  assign north_o.valid          = out_valid[PORT_NORTH];
  assign north_o.vc             = out_vc[PORT_NORTH];
  assign north_o.head           = out_head[PORT_NORTH];
  assign north_o.tail           = out_tail[PORT_NORTH];
  assign north_o.dst            = out_dst[PORT_NORTH];
  assign north_o.payload        = out_payload[PORT_NORTH];
  assign out_credit[PORT_NORTH] = north_o.credit;

  // South
  assign in_valid[PORT_SOUTH]   = south_i.valid;
  assign in_vc[PORT_SOUTH]      = south_i.vc;
  assign in_head[PORT_SOUTH]    = south_i.head;
  assign in_tail[PORT_SOUTH]    = south_i.tail;
  assign in_dst[PORT_SOUTH]     = south_i.dst;
  assign in_payload[PORT_SOUTH] = south_i.payload;
  assign south_i.credit         = in_credit[PORT_SOUTH];

  assign south_o.valid          = out_valid[PORT_SOUTH];
  assign south_o.vc             = out_vc[PORT_SOUTH];
  assign south_o.head           = out_head[PORT_SOUTH];
  assign south_o.tail           = out_tail[PORT_SOUTH];
  assign south_o.dst            = out_dst[PORT_SOUTH];
  assign south_o.payload        = out_payload[PORT_SOUTH];
  assign out_credit[PORT_SOUTH] = south_o.credit;

  // East
  assign in_valid[PORT_EAST]    = east_i.valid;
  assign in_vc[PORT_EAST]       = east_i.vc;
  assign in_head[PORT_EAST]     = east_i.head;
  assign in_tail[PORT_EAST]     = east_i.tail;
  assign in_dst[PORT_EAST]      = east_i.dst;
  assign in_payload[PORT_EAST]  = east_i.payload;
  assign east_i.credit          = in_credit[PORT_EAST];

  assign east_o.valid           = out_valid[PORT_EAST];
  assign east_o.vc              = out_vc[PORT_EAST];
  assign east_o.head            = out_head[PORT_EAST];
  assign east_o.tail            = out_tail[PORT_EAST];
  assign east_o.dst             = out_dst[PORT_EAST];
  assign east_o.payload         = out_payload[PORT_EAST];
  assign out_credit[PORT_EAST]  = east_o.credit;

  // West
  assign in_valid[PORT_WEST]    = west_i.valid;
  assign in_vc[PORT_WEST]       = west_i.vc;
  assign in_head[PORT_WEST]     = west_i.head;
  assign in_tail[PORT_WEST]     = west_i.tail;
  assign in_dst[PORT_WEST]      = west_i.dst;
  assign in_payload[PORT_WEST]  = west_i.payload;
  assign west_i.credit          = in_credit[PORT_WEST];

  assign west_o.valid           = out_valid[PORT_WEST];
  assign west_o.vc              = out_vc[PORT_WEST];
  assign west_o.head            = out_head[PORT_WEST];
  assign west_o.tail            = out_tail[PORT_WEST];
  assign west_o.dst             = out_dst[PORT_WEST];
  assign west_o.payload         = out_payload[PORT_WEST];
  assign out_credit[PORT_WEST]  = west_o.credit;

  // ==========================================================================
  // Input ports
  // ==========================================================================
  logic          [  N_PORTS-1:0][N_VC-1:0]             cand_valid;
  logic          [  N_PORTS-1:0][N_VC-1:0]             cand_head;
  logic          [  N_PORTS-1:0][N_VC-1:0]             cand_tail;
  logic          [  N_PORTS-1:0][N_VC-1:0][PORT_W-1:0] cand_port;
  logic          [  N_PORTS-1:0]                       grant;
  logic          [  N_PORTS-1:0]                       grant_vc;
  logic          [  N_PORTS-1:0]                       switch_head;
  logic          [  N_PORTS-1:0]                       switch_tail;
  jv_pkg::dest_t                                       switch_dst    [N_PORTS];
  logic          [PAYLOAD_W-1:0]                       switch_payload[N_PORTS];

  for (genvar port = 0; port < N_PORTS; port++) begin : g_input
    if (PORT_EN[port]) begin : g_on
      jv_router_input #(
          .MESH_COLS(MESH_COLS),
          .MESH_ROWS(MESH_ROWS),
          .PAYLOAD_W(PAYLOAD_W),
          .DEPTH    (DEPTH)
      ) u_input (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .x_i             (x_i),
          .y_i             (y_i),
          .link_valid_i    (in_valid[port]),
          .link_vc_i       (in_vc[port]),
          .link_head_i     (in_head[port]),
          .link_tail_i     (in_tail[port]),
          .link_dst_i      (in_dst[port]),
          .link_payload_i  (in_payload[port]),
          .link_credit_o   (in_credit[port]),
          .cand_valid_o    (cand_valid[port]),
          .cand_head_o     (cand_head[port]),
          .cand_tail_o     (cand_tail[port]),
          .cand_port_o     (cand_port[port]),
          .grant_i         (grant[port]),
          .grant_vc_i      (grant_vc[port]),
          .switch_head_o   (switch_head[port]),
          .switch_tail_o   (switch_tail[port]),
          .switch_dst_o    (switch_dst[port]),
          .switch_payload_o(switch_payload[port])
      );
    end else begin : g_off
      // Edge port: the parent ties the link off, so nothing is built here
      logic unused_edge_input;

      assign unused_edge_input   = ^{in_valid[port], in_vc[port], in_head[port], in_tail[port],
                                     in_dst[port], in_payload[port], grant[port],
                                     grant_vc[port]};
      assign in_credit[port] = '0;
      assign cand_valid[port] = '0;
      assign cand_head[port] = '0;
      assign cand_tail[port] = '0;
      assign cand_port[port] = '0;
      assign switch_head[port] = 1'b0;
      assign switch_tail[port] = 1'b0;
      assign switch_dst[port] = '0;
      assign switch_payload[port] = '0;
    end
  end

  // ==========================================================================
  // Downstream credits and output VC ownership
  // ==========================================================================
  // The local output feeds the stop's ejection buffers, the others a router
  // input.
  // A head claims its output VC and the tail releases it, so flits of two
  // packets never interleave on one VC of a link.
  logic [N_PORTS-1:0][N_VC-1:0][CREDIT_W-1:0] credit_cnt_q;
  logic [N_PORTS-1:0][N_VC-1:0]               credit_ok;
  logic [N_PORTS-1:0][N_VC-1:0]               vc_owned_q;
  logic [N_PORTS-1:0][N_VC-1:0][  PORT_W-1:0] vc_owner_q;
  logic [N_PORTS-1:0][N_VC-1:0]               consume;

  for (genvar out = 0; out < N_PORTS; out++) begin : g_out_vc
    for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
      if (PORT_EN[out]) begin : g_on
        localparam int unsigned DOWN_DEPTH = (out == PORT_LOCAL) ? VC_DEPTH : DEPTH;

        assign credit_ok[out][vc] = (credit_cnt_q[out][vc] != '0) || out_credit[out][vc];

        always_ff @(posedge clk_i) begin
          if (!rst_ni) begin
            credit_cnt_q[out][vc] <= CREDIT_W'(DOWN_DEPTH);
          end else if (out_credit[out][vc] != consume[out][vc]) begin
            credit_cnt_q[out][vc] <= consume[out][vc] ? credit_cnt_q[out][vc] - 1'b1
                                                      : credit_cnt_q[out][vc] + 1'b1;
          end
        end
      end else begin : g_off
        logic unused_edge_credit;

        assign credit_ok[out][vc] = 1'b0;
        assign credit_cnt_q[out][vc] = '0;
        assign unused_edge_credit = ^{out_credit[out][vc], consume[out][vc], credit_cnt_q[out][vc]};
      end
    end
  end

  // ==========================================================================
  // Free output VCs of the response network
  // ==========================================================================
  // A head takes the lowest free output VC that has a credit, and its body
  // follows on that VC as credits return.
  logic [N_PORTS-1:0][N_VC-1:0] free_vc;
  logic [N_PORTS-1:0]           pick_free;

  // Output VC held by the packet in flight at each input VC
  logic [N_PORTS-1:0][N_VC-1:0] path_vc_q;

  if (RESPONSE) begin : g_free
    // Body flits follow path_vc_q, so the owner record is left to checkers
    logic unused_owner;

    assign unused_owner = ^vc_owner_q;

    for (genvar out = 0; out < N_PORTS; out++) begin : g_out
      assign free_vc[out]   = credit_ok[out] & ~vc_owned_q[out];
      assign pick_free[out] = !free_vc[out][0];
    end
  end else begin : g_fixed
    logic unused_free;

    assign free_vc     = '0;
    assign pick_free   = '0;
    assign unused_free = ^{free_vc, pick_free, path_vc_q};
  end

  // ==========================================================================
  // Input arbitration: one VC per input port
  // ==========================================================================
  logic [N_PORTS-1:0][  N_VC-1:0] eligible;
  logic [N_PORTS-1:0]             in_request;
  logic [N_PORTS-1:0]             in_pick_vc;
  logic [N_PORTS-1:0][PORT_W-1:0] in_target;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_in_arb
    localparam logic [PORT_W-1:0] PORT_ID = PORT_W'(port);

    for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
      logic [PORT_W-1:0] target;

      assign target = cand_port[port][vc];

      if (RESPONSE) begin : g_any_vc
        assign eligible[port][vc] =
            cand_valid[port][vc] &&
            (cand_head[port][vc] ? (free_vc[target] != '0)
                                 : credit_ok[target][path_vc_q[port][vc]]);
      end else begin : g_fixed_vc
        assign eligible[port][vc] =
            cand_valid[port][vc] && credit_ok[target][vc] &&
            (cand_head[port][vc] ? !vc_owned_q[target][vc]
                                 : vc_owner_q[target][vc] == PORT_ID);
      end
    end

    // Only the index of the VC grant is needed
    /* verilator lint_off PINCONNECTEMPTY */
    jv_rr_arb #(
        .N(N_VC)
    ) u_vc_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (eligible[port]),
        .advance_i    (grant[port]),
        .grant_o      (),
        .grant_idx_o  (in_pick_vc[port]),
        .grant_valid_o(in_request[port])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign in_target[port] = cand_port[port][in_pick_vc[port]];
  end

  // ==========================================================================
  // Output arbitration: one input port per output port
  // ==========================================================================
  logic [N_PORTS-1:0][N_PORTS-1:0] out_request;
  logic [N_PORTS-1:0][N_PORTS-1:0] out_grant;
  logic [N_PORTS-1:0][ PORT_W-1:0] out_grant_idx;
  logic [N_PORTS-1:0]              out_grant_valid;

  for (genvar out = 0; out < N_PORTS; out++) begin : g_out_arb
    localparam logic [PORT_W-1:0] OUT_ID = PORT_W'(out);

    // Turns that XY routing never takes get no switch path
    for (genvar port = 0; port < N_PORTS; port++) begin : g_req
      if (turn_allowed(port, out)) begin : g_turn
        assign out_request[out][port] = in_request[port] && (in_target[port] == OUT_ID);
      end else begin : g_no_turn
        assign out_request[out][port] = 1'b0;
      end
    end

    if (PORT_EN[out]) begin : g_on
      jv_rr_arb #(
          .N(N_PORTS)
      ) u_port_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .req_i        (out_request[out]),
          .advance_i    (1'b1),
          .grant_o      (out_grant[out]),
          .grant_idx_o  (out_grant_idx[out]),
          .grant_valid_o(out_grant_valid[out])
      );
    end else begin : g_off
      logic unused_edge_request;

      assign unused_edge_request  = ^out_request[out];
      assign out_grant[out]       = '0;
      assign out_grant_idx[out]   = '0;
      assign out_grant_valid[out] = 1'b0;
    end
  end

  // Grants back to the inputs
  always_comb begin
    grant = '0;
    for (int unsigned out = 0; out < N_PORTS; out++) begin
      grant = grant | out_grant[out];
    end
  end

  assign grant_vc = in_pick_vc;

  // Output VC of each grant
  logic [N_PORTS-1:0] out_vc_pick;

  for (genvar out = 0; out < N_PORTS; out++) begin : g_out_vc_pick
    logic [PORT_W-1:0] winner;
    logic              winner_vc;

    assign winner    = out_grant_idx[out];
    assign winner_vc = in_pick_vc[winner];

    if (RESPONSE) begin : g_any_vc
      assign out_vc_pick[out] = cand_head[winner][winner_vc] ? pick_free[out]
                                                             : path_vc_q[winner][winner_vc];
    end else begin : g_fixed_vc
      assign out_vc_pick[out] = winner_vc;
    end
  end

  // Credit use and VC ownership follow the grants
  always_comb begin
    consume = '0;
    for (int unsigned out = 0; out < N_PORTS; out++) begin
      if (out_grant_valid[out]) begin
        consume[out][out_vc_pick[out]] = 1'b1;
      end
    end
  end

  for (genvar out = 0; out < N_PORTS; out++) begin : g_owner
    logic [PORT_W-1:0] winner;
    logic              winner_vc;

    assign winner    = out_grant_idx[out];
    assign winner_vc = in_pick_vc[winner];

    for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
      localparam logic VC_ID = 1'(vc);

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          vc_owned_q[out][vc] <= 1'b0;
          vc_owner_q[out][vc] <= PORT_LOCAL;
        end else if (out_grant_valid[out] && (out_vc_pick[out] == VC_ID)) begin
          vc_owned_q[out][vc] <= !cand_tail[winner][winner_vc];
          vc_owner_q[out][vc] <= winner;
        end
      end
    end
  end

  // A granted head records its output VC for the rest of its packet
  for (genvar port = 0; port < N_PORTS; port++) begin : g_path
    for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
      if (RESPONSE && PORT_EN[port]) begin : g_on
        always_ff @(posedge clk_i) begin
          if (!rst_ni) begin
            path_vc_q[port][vc] <= 1'b0;
          end else if (grant[port] && (grant_vc[port] == 1'(vc)) && cand_head[port][vc]) begin
            path_vc_q[port][vc] <= out_vc_pick[in_target[port]];
          end
        end
      end else begin : g_off
        assign path_vc_q[port][vc] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Switch and link traversal
  // ==========================================================================
  // The input of each grant is kept one-hot, so the crossbar is an AND-OR
  // over the inputs that can turn into the output.
  logic [N_PORTS-1:0]              xbar_valid_q;
  logic [N_PORTS-1:0][N_PORTS-1:0] xbar_sel_q;
  logic [N_PORTS-1:0]              xbar_vc_q;

  for (genvar out = 0; out < N_PORTS; out++) begin : g_xbar
    if (PORT_EN[out]) begin : g_on
      logic                          valid_q;
      logic                          vc_q;
      logic                          head_q;
      logic                          tail_q;
      jv_pkg::dest_t                 dst_q;
      logic          [PAYLOAD_W-1:0] payload_q;

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          xbar_valid_q[out] <= 1'b0;
          valid_q           <= 1'b0;
        end else begin
          xbar_valid_q[out] <= out_grant_valid[out];
          valid_q           <= xbar_valid_q[out];
        end
      end

      always_ff @(posedge clk_i) begin
        if (out_grant_valid[out]) begin
          xbar_sel_q[out] <= out_grant[out];
          xbar_vc_q[out]  <= out_vc_pick[out];
        end
      end

      logic                          switch_head_out;
      logic                          switch_tail_out;
      jv_pkg::dest_t                 switch_dst_out;
      logic          [PAYLOAD_W-1:0] switch_payload_out;

      always_comb begin
        switch_head_out    = 1'b0;
        switch_tail_out    = 1'b0;
        switch_dst_out     = '0;
        switch_payload_out = '0;
        for (int unsigned port = 0; port < N_PORTS; port++) begin
          if (turn_allowed(port, out) && PORT_EN[port]) begin
            switch_head_out    = switch_head_out | (switch_head[port] & xbar_sel_q[out][port]);
            switch_tail_out    = switch_tail_out | (switch_tail[port] & xbar_sel_q[out][port]);
            switch_dst_out     = switch_dst_out | (switch_dst[port] & {jv_pkg::DEST_W{xbar_sel_q[out][port]}});
            switch_payload_out = switch_payload_out
                               | (switch_payload[port] & {PAYLOAD_W{xbar_sel_q[out][port]}});
          end
        end
      end

      // Loaded in every cycle without an enable, because a receiver reads
      // the fields only while valid is asserted
      always_ff @(posedge clk_i) begin
        vc_q      <= xbar_vc_q[out];
        head_q    <= switch_head_out;
        tail_q    <= switch_tail_out;
        dst_q     <= switch_dst_out;
        payload_q <= switch_payload_out;
      end

      assign out_valid[out]   = valid_q;
      assign out_vc[out]      = vc_q;
      assign out_head[out]    = head_q;
      assign out_tail[out]    = tail_q;
      assign out_dst[out]     = dst_q;
      assign out_payload[out] = payload_q;
    end else begin : g_off
      logic unused_edge_xbar;

      assign xbar_valid_q[out] = 1'b0;
      assign xbar_sel_q[out]   = '0;
      assign xbar_vc_q[out]    = 1'b0;
      assign unused_edge_xbar  = ^{xbar_valid_q[out], xbar_sel_q[out], xbar_vc_q[out]};
      assign out_valid[out]    = 1'b0;
      assign out_vc[out]       = 1'b0;
      assign out_head[out]     = 1'b0;
      assign out_tail[out]     = 1'b0;
      assign out_dst[out]      = '0;
      assign out_payload[out]  = '0;
    end
  end

endmodule
