// ============================================================================
// tb_router.sv : Router testbench with random and adversarial traffic
// ============================================================================

module tb_router;

  import jv_router_pkg::*;

  localparam int unsigned MESH_COLS = 4;
  localparam int unsigned MESH_ROWS = 4;
  localparam int unsigned X = 1;
  localparam int unsigned Y = 2;
  localparam int unsigned PAYLOAD_W = jv_pkg::REQ_PL_W;
  localparam int unsigned N_VC = jv_pkg::N_VC;

  logic   clk;
  logic   rst_n;
  logic   src_rst_n;

  // ==========================================================================
  // Clock, watchdog
  // ==========================================================================
  longint cycle;
  longint watchdog_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Router and port models
  // ==========================================================================
  int packet_limit    [N_PORTS];
  int gap_percent;
  int target_port;
  int target_percent;
  int min_len;
  int max_len;
  int vc_mask;
  int max_delay;
  int stall_percent;
  bit src_done        [N_PORTS];
  bit sink_busy       [N_PORTS];
  bit src_credits_home[N_PORTS];

  jv_link_if #(.PAYLOAD_W(PAYLOAD_W)) in_link[N_PORTS] ();
  jv_link_if #(.PAYLOAD_W(PAYLOAD_W)) out_link[N_PORTS] ();

  jv_router #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS),
      .PAYLOAD_W(PAYLOAD_W)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .x_i    (jv_pkg::COORD_W'(X)),
      .y_i    (jv_pkg::COORD_W'(Y)),
      .local_i(in_link[PORT_LOCAL]),
      .local_o(out_link[PORT_LOCAL]),
      .north_i(in_link[PORT_NORTH]),
      .north_o(out_link[PORT_NORTH]),
      .south_i(in_link[PORT_SOUTH]),
      .south_o(out_link[PORT_SOUTH]),
      .east_i (in_link[PORT_EAST]),
      .east_o (out_link[PORT_EAST]),
      .west_i (in_link[PORT_WEST]),
      .west_o (out_link[PORT_WEST])
  );

  logic [N_PORTS-1:0] in_valid_mon;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_port
    assign in_valid_mon[port] = in_link[port].valid;

    tb_link_src #(
        .MESH_COLS(MESH_COLS),
        .MESH_ROWS(MESH_ROWS),
        .X        (X),
        .Y        (Y),
        .PORT     (port),
        .PAYLOAD_W(PAYLOAD_W)
    ) u_src (
        .clk_i         (clk),
        .rst_ni        (src_rst_n),
        .link          (in_link[port]),
        .packet_limit  (packet_limit[port]),
        .gap_percent   (gap_percent),
        .target_port   (target_port),
        .target_percent(target_percent),
        .min_len       (min_len),
        .max_len       (max_len),
        .vc_mask       (vc_mask),
        .done_o        (src_done[port]),
        .credits_home_o(src_credits_home[port])
    );

    tb_link_sink #(
        .MESH_COLS(MESH_COLS),
        .MESH_ROWS(MESH_ROWS),
        .X        (X),
        .Y        (Y),
        .PORT     (port),
        .PAYLOAD_W(PAYLOAD_W)
    ) u_sink (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .link         (out_link[port]),
        .max_delay    (max_delay),
        .stall_percent(stall_percent),
        .busy_o       (sink_busy[port])
    );
  end

  // ==========================================================================
  // Scoreboard totals
  // ==========================================================================
  // Sent and received packet counts per source port, VC and output port.
  // Sequence numbers are checked flit by flit in the sinks.
  function automatic int sent_count(int src, int vc, int out);
    case (src)
      0: return g_port[0].u_src.sent_packets[vc][out];
      1: return g_port[1].u_src.sent_packets[vc][out];
      2: return g_port[2].u_src.sent_packets[vc][out];
      3: return g_port[3].u_src.sent_packets[vc][out];
      default: return g_port[4].u_src.sent_packets[vc][out];
    endcase
  endfunction

  function automatic int recv_count(int src, int vc, int out);
    case (out)
      0: return g_port[0].u_sink.recv_packets[src][vc];
      1: return g_port[1].u_sink.recv_packets[src][vc];
      2: return g_port[2].u_sink.recv_packets[src][vc];
      3: return g_port[3].u_sink.recv_packets[src][vc];
      default: return g_port[4].u_sink.recv_packets[src][vc];
    endcase
  endfunction

  function automatic bit all_delivered();
    for (int src = 0; src < N_PORTS; src++) begin
      if (!src_done[src]) begin
        return 1'b0;
      end
      for (int vc = 0; vc < N_VC; vc++) begin
        for (int out = 0; out < N_PORTS; out++) begin
          if (sent_count(src, vc, out) != recv_count(src, vc, out)) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  int total_packets;
  int counted_packets;

  task automatic wait_delivered();
    do begin
      @(posedge clk);
    end while (!all_delivered());
  endtask

  task automatic check_totals(string phase);
    int sent;
    int recv;
    sent = 0;
    recv = 0;
    for (int src = 0; src < N_PORTS; src++) begin
      for (int vc = 0; vc < N_VC; vc++) begin
        for (int out = 0; out < N_PORTS; out++) begin
          if (sent_count(src, vc, out) != recv_count(src, vc, out)) begin
            $fatal(1, "%s: src %0d VC %0d out %0d sent %0d received %0d", phase, src, vc, out,
                   sent_count(src, vc, out), recv_count(src, vc, out));
          end
          sent += sent_count(src, vc, out);
          recv += recv_count(src, vc, out);
        end
      end
    end
    total_packets += recv - counted_packets;
    counted_packets = recv;
    $display("%s: %0d packets sent, %0d received", phase, sent, recv);
  endtask

  // Credits back at the buffer depth on every link once traffic has drained
  task automatic check_credits_home(string phase);
    for (int port = 0; port < N_PORTS; port++) begin
      while (sink_busy[port]) @(posedge clk);
    end
    repeat (4) @(posedge clk);
    for (int out = 0; out < N_PORTS; out++) begin
      for (int vc = 0; vc < N_VC; vc++) begin
        if (dut.credit_cnt_q[out][vc] != 3'((out == PORT_LOCAL) ? jv_pkg::VC_DEPTH : LINK_DEPTH))
        begin
          $fatal(1, "%s: output %0d VC %0d holds %0d credits after drain", phase, out, vc,
                 dut.credit_cnt_q[out][vc]);
        end
      end
    end
    for (int port = 0; port < N_PORTS; port++) begin
      if (!src_credits_home[port]) begin
        $fatal(1, "%s: credits of input %0d not all returned", phase, port);
      end
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic set_limits(int packets);
    for (int port = 0; port < N_PORTS; port++) begin
      packet_limit[port] = packets;
    end
  endtask

  task automatic run_phase(string phase, int packets);
    // Sources restart their count from zero with a new limit
    for (int port = 0; port < N_PORTS; port++) begin
      packet_limit[port] = packet_limit[port] + packets;
    end
    wait_delivered();
    check_totals(phase);
    check_credits_home(phase);
  endtask

  task automatic apply_reset(int cycles);
    rst_n     <= 1'b0;
    src_rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    // Sources leave reset one cycle early so that their first flit is on
    // the link in the first cycle the router is out of reset
    src_rst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic test_random();
    gap_percent    = 30;
    target_port    = -1;
    target_percent = 0;
    min_len        = 1;
    max_len        = 5;
    vc_mask        = 3;
    max_delay      = 6;
    stall_percent  = 10;
    run_phase("random, light backpressure", 1500);
    gap_percent   = 0;
    max_delay     = 20;
    stall_percent = 40;
    run_phase("random, heavy backpressure", 1500);
    gap_percent   = 60;
    max_delay     = 0;
    stall_percent = 0;
    run_phase("random, sparse", 500);
  endtask

  task automatic test_adversarial();
    gap_percent    = 0;
    min_len        = 1;
    max_len        = 5;
    vc_mask        = 3;
    max_delay      = 4;
    stall_percent  = 20;
    target_port    = PORT_LOCAL;
    target_percent = 75;
    run_phase("hotspot on local", 300);
    target_port = PORT_EAST;
    run_phase("hotspot on east", 300);
    target_percent = 100;
    for (int out = 0; out < N_PORTS; out++) begin
      target_port = out;
      run_phase($sformatf("all to output %0d", out), 150);
    end
    target_port    = -1;
    target_percent = 0;
    min_len        = 5;
    max_len        = 5;
    max_delay      = 12;
    run_phase("long packets", 300);
    vc_mask   = 1;
    max_delay = 30;
    run_phase("long packets, one VC, slow sinks", 100);
  endtask

  // One 5-flit packet stream from west to east on VC 0, nothing else
  task automatic test_full_rate();
    int     flits;
    longint first_in;
    longint first_out;
    longint span;
    longint consume_time   [$];
    int     round_trip_max;
    gap_percent    = 0;
    target_port    = PORT_EAST;
    target_percent = 100;
    min_len        = 5;
    max_len        = 5;
    vc_mask        = 1;
    max_delay      = 0;
    stall_percent  = 0;
    set_limits(0);
    packet_limit[PORT_WEST] = 40;
    flits                   = 40 * 5;
    round_trip_max          = 0;
    first_in                = -1;
    first_out               = -1;
    fork
      begin
        wait_delivered();
      end
      begin
        // Credit round trip of the east output: from the grant that takes a
        // credit to the cycle that credit is back
        forever begin
          @(posedge clk);
          if (first_in < 0 && in_link[PORT_WEST].valid) first_in = cycle;
          if (first_out < 0 && out_link[PORT_EAST].valid) first_out = cycle;
          if (out_link[PORT_EAST].credit[0]) begin
            int trip;
            trip = int'(cycle - consume_time.pop_front());
            if (trip > round_trip_max) round_trip_max = trip;
          end
          if (dut.consume[PORT_EAST][0]) consume_time.push_back(cycle);
        end
      end
    join_any
    disable fork;
    check_totals("full rate");
    span = g_port[PORT_EAST].u_sink.last_flit_cycle - g_port[PORT_EAST].u_sink.first_flit_cycle + 1;
    $display("full rate: %0d flits in %0d cycles (%0.3f flits per cycle)", flits, span,
             real'(flits) / real'(span));
    $display("full rate: router latency %0d cycles, credit round trip %0d cycles (grant to reuse)",
             first_out - first_in, round_trip_max);
    if (span != flits) begin
      $fatal(1, "full rate: link not saturated by a lone packet stream");
    end
    if (first_out - first_in != 2) begin
      $fatal(1, "full rate: router latency %0d cycles, expected 2", first_out - first_in);
    end
    if (round_trip_max > 4) begin
      $fatal(1, "full rate: credit round trip %0d cycles exceeds 4", round_trip_max);
    end
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after reset
  task automatic test_reset();
    gap_percent    = 0;
    target_port    = -1;
    target_percent = 0;
    min_len        = 1;
    max_len        = 5;
    vc_mask        = 3;
    max_delay      = 8;
    stall_percent  = 20;
    for (int round = 0; round < 3; round++) begin
      set_limits(100000);
      repeat (100 + 37 * round) @(posedge clk);
      // Everything in flight is lost with the reset, on both sides
      apply_reset(3 + round);
      counted_packets = 0;
      set_limits(120);
      #1;
      // First cycle out of reset: every source has a flit on its link
      for (int port = 0; port < N_PORTS; port++) begin
        if (!in_valid_mon[port]) begin
          $fatal(1, "reset: source %0d idle in the first cycle after reset", port);
        end
      end
      if (dut.credit_cnt_q[PORT_EAST][0] != 3'(LINK_DEPTH)) begin
        $fatal(1, "reset: credits not reloaded");
      end
      wait_delivered();
      check_totals($sformatf("reset round %0d", round));
      check_credits_home($sformatf("reset round %0d", round));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "router_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_router: test %s seed %0d", test, seed);
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_router.vcd");
      $dumpvars(0, tb_router);
    end
    watchdog_limit  = 400000;
    total_packets   = 0;
    counted_packets = 0;
    cycle           = 0;
    set_limits(0);
    gap_percent    = 0;
    target_port    = -1;
    target_percent = 0;
    min_len        = 1;
    max_len        = 1;
    vc_mask        = 3;
    max_delay      = 0;
    stall_percent  = 0;
    apply_reset(8);

    case (test)
      "router_random":      test_random();
      "router_adversarial": test_adversarial();
      "router_full_rate":   test_full_rate();
      "router_reset":       test_reset();
      default:              $fatal(1, "unknown test %s", test);
    endcase

    if (total_packets == 0) begin
      $fatal(1, "no packet was delivered");
    end
    $display("%0d packets checked in %0d cycles", total_packets, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
