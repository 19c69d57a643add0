// ============================================================================
// jv_router_formal.sv : Router proof harness
// ============================================================================

module jv_router_formal
  import jv_router_pkg::*;
#(
    parameter int unsigned MESH_COLS      = 2,
    parameter int unsigned MESH_ROWS      = 2,
    parameter int unsigned X              = 0,
    parameter int unsigned Y              = 0,
    parameter int unsigned PROGRESS_BOUND = 8,
    // Check the framing set or the progress bound instead of the inductive set
    parameter bit          BOUNDED        = 1'b0,
    parameter bit          PROGRESS       = 1'b0,
    // Response router: a head takes the lowest free output VC with a credit
    parameter bit          RESPONSE       = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus, constrained by the assumptions below
    input logic [N_PORTS-1:0]                    in_valid,
    input logic [N_PORTS-1:0]                    in_vc,
    input logic [N_PORTS-1:0]                    in_head,
    input logic [N_PORTS-1:0]                    in_tail,
    input logic [N_PORTS-1:0][jv_pkg::DEST_W-1:0] in_dst,
    input logic [N_PORTS-1:0]                    in_mark,
    input logic [N_PORTS-1:0][jv_pkg::N_VC-1:0]  down_pop
);

  import jv_pkg::N_VC;
  import jv_pkg::VC_DEPTH;
  import jv_pkg::dest_t;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // The payload carries the flit's own identity: input port, input VC,
  // packet parity and the order mark. The router never reads it.
  localparam int unsigned PAYLOAD_W = PORT_W + 3;
  localparam int unsigned N_NODES   = MESH_COLS * MESH_ROWS;
  localparam int unsigned IN_DEPTH  = RESPONSE ? RSP_DEPTH : LINK_DEPTH;
  localparam int unsigned CREDIT_W  = $clog2(((IN_DEPTH > VC_DEPTH) ? IN_DEPTH : VC_DEPTH) + 1);
  localparam int unsigned COUNT_W   = 5;

  localparam logic [N_PORTS-1:0] PORT_EN = port_enable(MESH_COLS, MESH_ROWS, X, Y);

  localparam logic [jv_pkg::MAX_NODES-1:0][PORT_W-1:0] ROUTE = route_table(
      MESH_COLS, MESH_ROWS, X, Y
  );

  // One set of assertions per run
  localparam bit SKIP_INDUCTIVE = BOUNDED || PROGRESS;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic              vc;
    logic              parity;
    logic              mark;
  } ident_t;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // ==========================================================================
  // Router at one mesh position
  // ==========================================================================
  jv_link_if #(.PAYLOAD_W(PAYLOAD_W)) link_in[N_PORTS] ();
  jv_link_if #(.PAYLOAD_W(PAYLOAD_W)) link_out[N_PORTS] ();

  jv_router #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS),
      .PORT_EN  (PORT_EN),
      .PAYLOAD_W(PAYLOAD_W),
      .RESPONSE (RESPONSE)
  ) u_router (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .x_i    (jv_pkg::COORD_W'(X)),
      .y_i    (jv_pkg::COORD_W'(Y)),
      .local_i(link_in[PORT_LOCAL]),
      .local_o(link_out[PORT_LOCAL]),
      .north_i(link_in[PORT_NORTH]),
      .north_o(link_out[PORT_NORTH]),
      .south_i(link_in[PORT_SOUTH]),
      .south_o(link_out[PORT_SOUTH]),
      .east_i (link_in[PORT_EAST]),
      .east_o (link_out[PORT_EAST]),
      .west_i (link_in[PORT_WEST]),
      .west_o (link_out[PORT_WEST])
  );

  // ==========================================================================
  // Link signals by port
  // ==========================================================================
  logic   [N_PORTS-1:0]           sent;
  logic   [N_PORTS-1:0][N_VC-1:0] up_credit;
  logic   [N_PORTS-1:0]           out_valid;
  logic   [N_PORTS-1:0]           out_vc;
  logic   [N_PORTS-1:0]           out_head;
  logic   [N_PORTS-1:0]           out_tail;
  dest_t  [N_PORTS-1:0]           out_dst;
  ident_t [N_PORTS-1:0]           out_ident;
  logic   [N_PORTS-1:0][N_VC-1:0] down_credit_q;
  ident_t [N_PORTS-1:0]           in_ident;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_link
    assign sent[port]            = PORT_EN[port] && in_valid[port];
    assign link_in[port].valid   = sent[port];
    assign link_in[port].vc      = in_vc[port];
    assign link_in[port].head    = in_head[port];
    assign link_in[port].tail    = in_tail[port];
    assign link_in[port].dst     = dest_t'(in_dst[port]);
    assign link_in[port].payload = in_ident[port];
    assign up_credit[port]       = link_in[port].credit;

    assign out_valid[port]       = link_out[port].valid;
    assign out_vc[port]          = link_out[port].vc;
    assign out_head[port]        = link_out[port].head;
    assign out_tail[port]        = link_out[port].tail;
    assign out_dst[port]         = link_out[port].dst;
    assign out_ident[port]       = ident_t'(link_out[port].payload);
    assign link_out[port].credit = PORT_EN[port] ? down_credit_q[port] : '0;
  end

  // ==========================================================================
  // Upstream senders
  // ==========================================================================
  // Each sender keeps its credits and its packet state per VC. A flit may
  // use a credit that arrives in the same cycle.
  logic [N_PORTS-1:0][N_VC-1:0][CREDIT_W-1:0] up_count_q;
  logic [N_PORTS-1:0][N_VC-1:0]               up_open_q;
  logic [N_PORTS-1:0][N_VC-1:0]               up_parity_q;
  dest_t [N_PORTS-1:0][N_VC-1:0]              up_dst_q;
  logic [N_PORTS-1:0][N_VC-1:0][2:0]          up_len_q;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_up
    localparam logic [PORT_W-1:0] PORT_ID = PORT_W'(port);

    logic              vc;
    dest_t             dst;
    logic [PORT_W-1:0] route;

    assign vc    = in_vc[port];
    assign dst   = dest_t'(in_dst[port]);
    assign route = ROUTE[dst.node];

    assign in_ident[port] = '{
            port: PORT_ID,
            vc: vc,
            parity: up_open_q[port][vc] ? up_parity_q[port][vc] : !up_parity_q[port][vc],
            mark: in_mark[port]
        };

    for (genvar v = 0; v < N_VC; v++) begin : g_vc
      logic hit;

      assign hit = sent[port] && (vc == 1'(v));

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          up_count_q[port][v]  <= CREDIT_W'(IN_DEPTH);
          up_open_q[port][v]   <= 1'b0;
          up_parity_q[port][v] <= 1'b0;
          up_len_q[port][v]    <= '0;
        end else begin
          up_count_q[port][v] <= up_count_q[port][v] - CREDIT_W'(hit) + CREDIT_W'(up_credit[port][v]);
          if (hit) begin
            up_open_q[port][v] <= !in_tail[port];
            up_len_q[port][v]  <= in_head[port] ? 3'd1 : up_len_q[port][v] + 3'd1;
            if (in_head[port]) begin
              up_parity_q[port][v] <= !up_parity_q[port][v];
              up_dst_q[port][v]    <= dst;
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_ni && sent[port]) begin
        // Credit held or arriving now
        assume ((up_count_q[port][vc] != '0) || up_credit[port][vc]);

        // Framing: one packet at a time per VC, destination fixed inside it
        assume (in_head[port] == !up_open_q[port][vc]);
        assume (in_head[port] || (dst == up_dst_q[port][vc]));

        // Response packets are one flit or four
        if (RESPONSE && !in_head[port]) begin
          assume (in_tail[port] == (32'(up_len_q[port][vc]) == RSP_LONG_FLITS - 1));
        end

        // Legal XY arrivals inside the mesh
        assume (32'(dst.node) < N_NODES);
        if (port != PORT_LOCAL) begin
          assume (route != PORT_ID);
        end
        if (port == PORT_NORTH || port == PORT_SOUTH) begin
          assume ((route != PORT_EAST) && (route != PORT_WEST));
        end
      end
      if (!rst_ni) begin
        assume (!in_valid[port]);
      end
    end
  end

  // ==========================================================================
  // Downstream receivers
  // ==========================================================================
  // A receiver frees a slot when it pleases and returns the credit in the
  // next cycle. It may free the slot of a flit that arrives in that cycle.
  logic [N_PORTS-1:0][N_VC-1:0][CREDIT_W-1:0] down_occ_q;
  logic [N_PORTS-1:0][N_VC-1:0]               down_open_q;
  ident_t [N_PORTS-1:0][N_VC-1:0]             down_ident_q;
  dest_t [N_PORTS-1:0][N_VC-1:0]              down_dst_q;

  for (genvar out = 0; out < N_PORTS; out++) begin : g_down
    for (genvar v = 0; v < N_VC; v++) begin : g_vc
      logic arrive;

      assign arrive = out_valid[out] && (out_vc[out] == 1'(v));

      always_comb begin
        if (down_pop[out][v]) begin
          assume ((down_occ_q[out][v] != '0) || arrive);
        end
      end

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          down_occ_q[out][v]    <= '0;
          down_credit_q[out][v] <= 1'b0;
          down_open_q[out][v]   <= 1'b0;
        end else begin
          down_occ_q[out][v]    <= down_occ_q[out][v] + CREDIT_W'(arrive)
                                   - CREDIT_W'(down_pop[out][v]);
          down_credit_q[out][v] <= down_pop[out][v];
          if (arrive) begin
            down_open_q[out][v] <= !out_tail[out];
            if (out_head[out]) begin
              down_ident_q[out][v] <= out_ident[out];
              down_dst_q[out][v]   <= out_dst[out];
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Input port and VC of each flit in the switch stage
  // ==========================================================================
  // The router keeps the input one-hot, so its index is rebuilt here.
  logic [N_PORTS-1:0][PORT_W-1:0] xbar_in;

  always_comb begin
    for (int unsigned out = 0; out < N_PORTS; out++) begin
      xbar_in[out] = '0;
      for (int unsigned port = 0; port < N_PORTS; port++) begin
        if (u_router.xbar_sel_q[out][port]) begin
          xbar_in[out] = xbar_in[out] | PORT_W'(port);
        end
      end
    end
  end

  for (genvar out = 0; out < N_PORTS; out++) begin : g_switch_onehot
    a_switch_onehot :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !u_router.xbar_valid_q[out]
                     || (($countones(u_router.xbar_sel_q[out]) == 1)
                         && turn_allowed(32'(xbar_in[out]), out)));
  end

  // The router keeps only the output VC there, which a response router may
  // change, so the harness records the input VC of every grant.
  logic [N_PORTS-1:0] switch_in_vc_q;

  for (genvar out = 0; out < N_PORTS; out++) begin : g_switch_vc
    always_ff @(posedge clk_i) begin
      if (u_router.out_grant_valid[out]) begin
        switch_in_vc_q[out] <= u_router.in_pick_vc[u_router.out_grant_idx[out]];
      end
    end
  end

  // ==========================================================================
  // Flits held inside the router
  // ==========================================================================
  // Count of flits of each input VC that arrived and have not yet left on
  // any output, against the router's own buffers and pipeline.
  logic [N_PORTS-1:0][N_VC-1:0][COUNT_W-1:0] held_q;
  logic [N_PORTS-1:0][N_VC-1:0][COUNT_W-1:0] left_now;
  logic [N_PORTS-1:0][N_VC-1:0][COUNT_W-1:0] stored;
  logic [N_PORTS-1:0][N_VC-1:0][CREDIT_W-1:0] buffer_count;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_held
    localparam logic [PORT_W-1:0] PORT_ID = PORT_W'(port);

    for (genvar v = 0; v < N_VC; v++) begin : g_vc
      logic [N_PORTS-1:0] on_link;
      logic [N_PORTS-1:0] in_switch;

      for (genvar out = 0; out < N_PORTS; out++) begin : g_out
        assign on_link[out]   = out_valid[out] && (out_ident[out].port == PORT_ID)
                              && (out_ident[out].vc == 1'(v));
        assign in_switch[out] = u_router.xbar_valid_q[out] && (xbar_in[out] == PORT_ID)
                              && (switch_in_vc_q[out] == 1'(v));
      end

      if (PORT_EN[port]) begin : g_on
        assign buffer_count[port][v] = CREDIT_W'(u_router.g_input[port].g_on.u_input.count_q[v]);
      end else begin : g_off
        assign buffer_count[port][v] = '0;
      end

      assign left_now[port][v] = COUNT_W'($countones(on_link));
      assign stored[port][v]    = left_now[port][v] + COUNT_W'($countones(in_switch))
                                + COUNT_W'(buffer_count[port][v]);

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          held_q[port][v] <= '0;
        end else begin
          held_q[port][v] <= held_q[port][v] + COUNT_W'(sent[port] && (in_vc[port] == 1'(v)))
                             - left_now[port][v];
        end
      end
    end
  end

  // ==========================================================================
  // Tracked flit
  // ==========================================================================
  // One arbitrary flit of one arbitrary input VC carries the mark. Flits of
  // that VC that leave after it arrived count down the older ones.
  logic [PORT_W-1:0]  star_port_q;
  logic               star_vc_q;
  logic               mark_sent_q;
  logic               mark_inside_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               mark_in;
  logic               mark_out;
  logic               star_out;
  logic [COUNT_W-1:0] star_left;

  // Free constants: never written after the start
  always_ff @(posedge clk_i) begin
    star_port_q <= star_port_q;
    star_vc_q   <= star_vc_q;
  end

  always_comb begin
    assume ((32'(star_port_q) < N_PORTS) && PORT_EN[star_port_q]);
    for (int unsigned port = 0; port < N_PORTS; port++) begin
      if (in_mark[port]) begin
        assume (sent[port] && (PORT_W'(port) == star_port_q) && (in_vc[port] == star_vc_q));
        assume (!mark_sent_q);
      end
    end
  end

  always_comb begin
    mark_in   = sent[star_port_q] && in_mark[star_port_q];
    mark_out  = 1'b0;
    star_out  = 1'b0;
    for (int unsigned out = 0; out < N_PORTS; out++) begin
      if (out_valid[out] && (out_ident[out].port == star_port_q) && (out_ident[out].vc == star_vc_q)) begin
        star_out = 1'b1;
        if (out_ident[out].mark) begin
          mark_out = 1'b1;
        end
      end
    end
    star_left = left_now[star_port_q][star_vc_q];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mark_sent_q   <= 1'b0;
      mark_inside_q <= 1'b0;
      ahead_q       <= '0;
    end else begin
      if (mark_in) begin
        mark_sent_q   <= 1'b1;
        mark_inside_q <= 1'b1;
        ahead_q       <= held_q[star_port_q][star_vc_q] - star_left;
      end else if (mark_out) begin
        mark_inside_q <= 1'b0;
      end else if (star_out && mark_inside_q) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================
  // Cycles that the front flit of an input VC has spent as a head whose
  // output VC is free and has a credit, without being granted
  logic [N_PORTS-1:0][N_VC-1:0][COUNT_W-1:0] wait_q;
  logic [N_PORTS-1:0][N_VC-1:0]              ready_head;
  logic [N_PORTS-1:0][N_VC-1:0]              taken;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_wait
    for (genvar v = 0; v < N_VC; v++) begin : g_vc
      logic [PORT_W-1:0] target;

      assign target = u_router.cand_port[port][v];

      // A response head may take either VC that is free and has a credit
      if (RESPONSE) begin : g_any_vc
        logic [N_VC-1:0] open_vc;

        for (genvar w = 0; w < N_VC; w++) begin : g_w
          assign open_vc[w] = !u_router.vc_owned_q[target][w]
              && ((u_router.credit_cnt_q[target][w] != '0) || u_router.out_credit[target][w]);
        end

        assign ready_head[port][v] = u_router.cand_valid[port][v] && u_router.cand_head[port][v]
                                     && (open_vc != '0);
      end else begin : g_own_vc
        assign ready_head[port][v] =
            u_router.cand_valid[port][v] && u_router.cand_head[port][v]
            && ((u_router.credit_cnt_q[target][v] != '0) || u_router.out_credit[target][v])
            && !u_router.vc_owned_q[target][v];
      end
      assign taken[port][v] = u_router.grant[port] && (u_router.grant_vc[port] == 1'(v));

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          wait_q[port][v] <= '0;
        end else if (ready_head[port][v] && !taken[port][v]) begin
          wait_q[port][v] <= (wait_q[port][v] == '1) ? wait_q[port][v] : wait_q[port][v] + 1'b1;
        end else begin
          wait_q[port][v] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Flits held per VC over all ports
  // ==========================================================================
  logic [N_VC-1:0][COUNT_W-1:0] vc_held_q;
  logic [N_VC-1:0][COUNT_W-1:0] vc_stored;
  logic [N_VC-1:0][COUNT_W-1:0] vc_arrived;
  logic [N_VC-1:0][COUNT_W-1:0] vc_left;

  always_comb begin
    vc_stored  = '0;
    vc_arrived = '0;
    vc_left    = '0;
    for (int unsigned v = 0; v < N_VC; v++) begin
      for (int unsigned port = 0; port < N_PORTS; port++) begin
        vc_stored[v]  += COUNT_W'(buffer_count[port][v]);
        vc_stored[v]  += COUNT_W'(u_router.xbar_valid_q[port] && (switch_in_vc_q[port] == 1'(v)));
        vc_stored[v]  += COUNT_W'(out_valid[port] && (out_ident[port].vc == 1'(v)));
        vc_left[v]    += COUNT_W'(out_valid[port] && (out_ident[port].vc == 1'(v)));
        vc_arrived[v] += COUNT_W'(sent[port] && (in_vc[port] == 1'(v)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vc_held_q <= '0;
    end else begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        vc_held_q[v] <= vc_held_q[v] + vc_arrived[v] - vc_left[v];
      end
    end
  end

  // ==========================================================================
  // Identity of every flit inside the router
  // ==========================================================================
  // Buffer slots, switch registers and output registers hold flits of the
  // right input port and VC, and the tracked flit sits behind exactly
  // ahead_q older flits of its VC. These make the proof inductive.
  localparam int unsigned FLIT_W = 2 + jv_pkg::DEST_W + PAYLOAD_W;

  logic [COUNT_W-1:0] star_pipe;

  assign star_pipe = stored[star_port_q][star_vc_q] - COUNT_W'(buffer_count[star_port_q][star_vc_q]);

  logic [N_PORTS-1:0][N_VC-1:0][IN_DEPTH-1:0] slot_full;
  logic [N_PORTS-1:0][N_VC-1:0][IN_DEPTH-1:0] slot_marked;
  logic [N_PORTS-1:0][N_VC-1:0][IN_DEPTH-1:0] slot_at_ahead;
  ident_t [N_PORTS-1:0][N_VC-1:0][IN_DEPTH-1:0] slot_ident;

  // Slot distance modulo the buffer depth
  function automatic logic [1:0] slot_age(int unsigned slot, logic [1:0] read_slot);
    return 2'((slot + IN_DEPTH - 32'(read_slot)) % IN_DEPTH);
  endfunction

  for (genvar port = 0; port < N_PORTS; port++) begin : g_slot
    for (genvar v = 0; v < N_VC; v++) begin : g_vc
      if (PORT_EN[port]) begin : g_ptr
        a_buffer_pointers :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                         || ((32'(u_router.g_input[port].g_on.u_input.rd_ptr_q[v]) < IN_DEPTH)
                             && (u_router.g_input[port].g_on.u_input.wr_ptr_q[v]
                                 == 2'((32'(u_router.g_input[port].g_on.u_input.rd_ptr_q[v])
                                        + 32'(buffer_count[port][v])) % IN_DEPTH))));
      end

      for (genvar k = 0; k < IN_DEPTH; k++) begin : g_k
        if (PORT_EN[port]) begin : g_on
          logic [FLIT_W-1:0] entry;
          logic [1:0]        age;

          assign entry = u_router.g_input[port].g_on.u_input.slot_q[v*IN_DEPTH+k];
          assign age   = slot_age(k, u_router.g_input[port].g_on.u_input.rd_ptr_q[v]);
          assign slot_ident[port][v][k]    = ident_t'(entry[PAYLOAD_W-1:0]);
          assign slot_full[port][v][k]     = (CREDIT_W'(age) < buffer_count[port][v]);
          assign slot_marked[port][v][k]   = slot_full[port][v][k] && slot_ident[port][v][k].mark;
          assign slot_at_ahead[port][v][k] = slot_full[port][v][k] && (COUNT_W'(age) + star_pipe == ahead_q);

          a_slot_ident :
          assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !slot_full[port][v][k]
                           || ((slot_ident[port][v][k].port == PORT_W'(port))
                               && (slot_ident[port][v][k].vc == 1'(v))));
        end else begin : g_off
          assign slot_ident[port][v][k]    = '0;
          assign slot_full[port][v][k]     = 1'b0;
          assign slot_marked[port][v][k]   = 1'b0;
          assign slot_at_ahead[port][v][k] = 1'b0;
        end
      end
    end
  end

  // A granted flit is read from its slot in the next cycle. The slot is the
  // one behind the read pointer of its VC, and its credit is on the way back.
  for (genvar out = 0; out < N_PORTS; out++) begin : g_read
    for (genvar port = 0; port < N_PORTS; port++) begin : g_port
      if (PORT_EN[port]) begin : g_on
        logic                   reading;
        logic [1:0]             read_slot;
        logic [2*IN_DEPTH-1:0] read_sel;

        assign reading   = u_router.xbar_valid_q[out] && (xbar_in[out] == PORT_W'(port));
        assign read_slot = 2'((32'(u_router.g_input[port].g_on.u_input.rd_ptr_q[switch_in_vc_q[out]])
                               + IN_DEPTH - 1) % IN_DEPTH);
        assign read_sel  = (2*IN_DEPTH)'(1) << (32'(switch_in_vc_q[out]) * IN_DEPTH
                                               + 32'(read_slot));

        a_read_slot :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !reading
                         || ((u_router.g_input[port].g_on.u_input.switch_sel_q == read_sel)
                             && u_router.g_input[port].g_on.u_input.credit_q[switch_in_vc_q[out]]));
      end
    end
  end

  // Switch registers feed the output registers one cycle later
  logic [N_PORTS-1:0] switch_marked;

  for (genvar out = 0; out < N_PORTS; out++) begin : g_switch
    ident_t switch_ident;

    assign switch_ident       = ident_t'(u_router.switch_payload[xbar_in[out]]);
    assign switch_marked[out] = u_router.xbar_valid_q[out] && switch_ident.mark;

    a_switch_ident :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !u_router.xbar_valid_q[out]
                     || ((switch_ident.port == xbar_in[out])
                         && (switch_ident.vc == switch_in_vc_q[out])
                         && (32'(xbar_in[out]) < N_PORTS) && PORT_EN[xbar_in[out]]));

    a_output_ident :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !out_valid[out]
                     || ((RESPONSE || (out_ident[out].vc == out_vc[out]))
                         && (32'(out_ident[out].port) < N_PORTS) && PORT_EN[out_ident[out].port]));
  end

  // An input is granted at most once per cycle, so each stage holds at most
  // one flit of each input port
  for (genvar port = 0; port < N_PORTS; port++) begin : g_one_per_stage
    localparam logic [PORT_W-1:0] PORT_ID = PORT_W'(port);

    logic [N_PORTS-1:0] in_switch_any;
    logic [N_PORTS-1:0] on_link_any;

    for (genvar out = 0; out < N_PORTS; out++) begin : g_out
      assign in_switch_any[out] = u_router.xbar_valid_q[out] && (xbar_in[out] == PORT_ID);
      assign on_link_any[out]   = out_valid[out] && (out_ident[out].port == PORT_ID);
    end

    a_one_switch :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || ($countones(in_switch_any) <= 1));

    a_one_link :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || ($countones(on_link_any) <= 1));
  end

  // Marks: at most one inside, only while tracked, and in its place
  logic [N_PORTS-1:0] out_marked;
  logic [7:0]         marks_inside;

  always_comb begin
    for (int unsigned out = 0; out < N_PORTS; out++) begin
      out_marked[out] = out_valid[out] && out_ident[out].mark;
    end
    marks_inside = 8'($countones(slot_marked)) + 8'($countones(switch_marked))
                 + 8'($countones(out_marked));
  end

  a_mark_count :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || (marks_inside == 8'(mark_inside_q)));

  a_mark_place :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !mark_inside_q
                   || (|(slot_marked[star_port_q][star_vc_q] & slot_at_ahead[star_port_q][star_vc_q]))
                   || ((switch_marked != '0) && (ahead_q == left_now[star_port_q][star_vc_q]))
                   || ((out_marked != '0) && (ahead_q == '0)));

  // A mark is only ever found on the tracked input VC
  logic mark_elsewhere;

  always_comb begin
    mark_elsewhere = 1'b0;
    for (int unsigned port = 0; port < N_PORTS; port++) begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        if ((slot_marked[port][v] != '0)
            && ((PORT_W'(port) != star_port_q) || (1'(v) != star_vc_q))) begin
          mark_elsewhere = 1'b1;
        end
      end
    end
    for (int unsigned out = 0; out < N_PORTS; out++) begin
      if (switch_marked[out]
          && ((xbar_in[out] != star_port_q) || (switch_in_vc_q[out] != star_vc_q))) begin
        mark_elsewhere = 1'b1;
      end
      if (out_marked[out] && ((out_ident[out].port != star_port_q) || (out_ident[out].vc != star_vc_q))) begin
        mark_elsewhere = 1'b1;
      end
    end
  end

  a_mark_home :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !mark_elsewhere);

  a_mark_sent :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !mark_inside_q || mark_sent_q);

  a_ahead_bound :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !mark_inside_q
                   || (ahead_q < held_q[star_port_q][star_vc_q]));

  // ==========================================================================
  // Properties
  // ==========================================================================
  for (genvar v = 0; v < N_VC; v++) begin : g_vc_total
    // Nothing lost or duplicated, counted per VC over all ports
    a_vc_flits_conserved :
    assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || (vc_held_q[v] == vc_stored[v]));
  end

  for (genvar port = 0; port < N_PORTS; port++) begin : g_prop
    for (genvar v = 0; v < N_VC; v++) begin : g_vc
      if (PORT_EN[port]) begin : g_on
        logic arrive;
        logic [CREDIT_W:0] inflight;

        assign arrive   = out_valid[port] && (out_vc[port] == 1'(v));
        assign inflight = (CREDIT_W + 1)'(u_router.xbar_valid_q[port] && (u_router.xbar_vc_q[port] == 1'(v)))
                        + (CREDIT_W + 1)'(arrive);

        // The local output feeds a stop, the others a router input
        localparam int unsigned DOWN_DEPTH = (port == PORT_LOCAL) ? VC_DEPTH : IN_DEPTH;

        // Credit counter range
        a_credit_bound :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || (u_router.credit_cnt_q[port][v] <= CREDIT_W'(DOWN_DEPTH)));

        a_credit_no_underflow :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !u_router.consume[port][v]
                         || (u_router.credit_cnt_q[port][v] != '0) || down_credit_q[port][v]);

        // Credits held, in flight, buffered downstream and on the way back
        a_credit_conserved :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                         || ((CREDIT_W + 2)'(u_router.credit_cnt_q[port][v]) + (CREDIT_W + 2)'(inflight)
                             + (CREDIT_W + 2)'(down_occ_q[port][v]) + (CREDIT_W + 2)'(down_credit_q[port][v])
                             == (CREDIT_W + 2)'(DOWN_DEPTH)));

        // Input side: sender credits, buffered flits and credits on the way back
        a_input_credit_conserved :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE
                         || ((CREDIT_W + 2)'(up_count_q[port][v]) + (CREDIT_W + 2)'(buffer_count[port][v])
                             + (CREDIT_W + 2)'(up_credit[port][v]) == (CREDIT_W + 2)'(IN_DEPTH)));

        // Request VC kept from input to output
        if (!RESPONSE) begin : g_vc_kept
          a_vc_kept :
          assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !arrive || (out_ident[port].vc == out_vc[port]));
        end

        // Nothing lost or duplicated, per input VC
        a_flits_conserved :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || (held_q[port][v] == stored[port][v]));

        // No flit without a credit: the receiver never overflows
        a_no_flit_without_credit :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !arrive || (down_occ_q[port][v] < CREDIT_W'(DOWN_DEPTH)));

        if (BOUNDED && !PROGRESS) begin : g_bounded
          // Output framing: one packet per output VC from head to tail
          a_head_opens :
          assert property (@(posedge clk_i) !rst_ni || !arrive || (out_head[port] == !down_open_q[port][v]));

          a_no_interleave :
          assert property (@(posedge clk_i) !rst_ni || !arrive || out_head[port]
                           || ((out_ident[port].port == down_ident_q[port][v].port)
                               && (out_ident[port].vc == down_ident_q[port][v].vc)
                               && (out_ident[port].parity == down_ident_q[port][v].parity)
                               && (out_dst[port] == down_dst_q[port][v])));
        end

        if (PROGRESS) begin : g_progress
          // Progress of a head with a free, credited output VC
          a_progress :
          assert property (@(posedge clk_i) !rst_ni || (wait_q[port][v] < COUNT_W'(PROGRESS_BOUND)));
        end
      end else begin : g_off
        a_edge_quiet :
        assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || (!out_valid[port] && (held_q[port][v] == '0)));
      end
    end
  end

  // A response head passes over VC 0 only when it is owned or out of credits
  for (genvar out = 0; out < N_PORTS; out++) begin : g_lowest
    if (BOUNDED && !PROGRESS && RESPONSE && PORT_EN[out]) begin : g_on
      logic [PORT_W-1:0] winner;

      assign winner = u_router.out_grant_idx[out];

      a_head_lowest_vc :
      assert property (@(posedge clk_i) !rst_ni || !u_router.out_grant_valid[out]
                       || !u_router.cand_head[winner][u_router.in_pick_vc[winner]]
                       || (u_router.out_vc_pick[out] == 1'b0) || u_router.vc_owned_q[out][0]
                       || ((u_router.credit_cnt_q[out][0] == '0) && !u_router.out_credit[out][0]));
    end
  end

  // Arrival order of the tracked input VC
  a_order_older :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !star_out || mark_out || !mark_inside_q || (ahead_q != '0));

  a_order_mark :
  assert property (@(posedge clk_i) !rst_ni || SKIP_INDUCTIVE || !mark_out || (mark_inside_q && (ahead_q == '0)));

endmodule
