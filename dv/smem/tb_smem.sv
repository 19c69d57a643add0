// ============================================================================
// tb_smem.sv : Shared-memory bank testbench
// ============================================================================

module tb_smem;

  import jv_pkg::*;
  import tb_smem_pkg::*;

  localparam int unsigned NODE = 5;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned STALL_MAX = 2_000;

  typedef struct packed {
    logic    head;
    logic    tail;
    req_pl_t payload;
  } tflit_t;

  // ==========================================================================
  // Clock, reset and links
  // ==========================================================================
  logic clk;
  logic rst_n = 1'b0;
  bit   rst_req;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) req_if ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) rsp_if ();
  jv_bank_ctrl_if ctrl_if ();

  jv_smem_bank dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .node_i (NODE_W'(NODE)),
      .req_in (req_if),
      .rsp_out(rsp_if),
      .ctrl   (ctrl_if)
  );

  smem_model model;

  // Knobs
  int unsigned gap_pct;
  int unsigned sink_pct;
  longint      cycle;

  // ==========================================================================
  // Request driver, acting as the mesh stop
  // ==========================================================================
  // Both streams share request VC 0, the only VC the stop delivers to a
  // bank, so a packet once started is sent to its tail before the other
  // stream may go
  tflit_t drv_q0[$];
  tflit_t drv_q1[$];
  int     drv_credit[N_VC];
  int     drv_open = -1;
  longint head_in_cycle;
  longint release_cycle;
  longint first_after_release;

  always @(posedge clk) begin
    rst_n <= !rst_req;
    if (rst_req) begin
      req_if.valid <= 1'b0;
      drv_open = -1;
      for (int v = 0; v < N_VC; v++) drv_credit[v] = VC_DEPTH;
    end else begin
      bit     can0;
      bit     can1;
      int     s;
      tflit_t f;
      if (!rst_n) begin
        release_cycle       = cycle;
        first_after_release = -1;
      end
      for (int c = 0; c < N_VC; c++) if (req_if.credit[c] && rst_n) drv_credit[c]++;
      can0 = drv_q0.size() > 0 && drv_open != 1;
      can1 = drv_q1.size() > 0 && drv_open != 0;
      if ((can0 || can1) && drv_credit[0] > 0 && ($urandom_range(99) >= gap_pct)) begin
        if (can0 && can1) s = $urandom_range(1);
        else s = can1 ? 1 : 0;
        f = (s == 0) ? drv_q0.pop_front() : drv_q1.pop_front();
        drv_credit[0]--;
        drv_open = f.tail ? -1 : s;
        req_if.valid   <= 1'b1;
        req_if.vc      <= 1'b0;
        req_if.head    <= f.head;
        req_if.tail    <= f.tail;
        req_if.dst     <= '{node: NODE_W'(NODE), ep: EP_BANK};
        req_if.payload <= f.payload;
        if (f.head) head_in_cycle = cycle;
        if (first_after_release < 0) first_after_release = cycle;
      end else begin
        req_if.valid   <= 1'b0;
        req_if.payload <= 'x;
      end
    end
  end

  // ==========================================================================
  // Response sink with a router input buffer per VC
  // ==========================================================================
  expect_t      exp_map[int];
  int           next_seq[2];
  int           sent_seq[2];
  bit           tag_busy[MAX_NODES][32];
  int           sink_count[N_VC];
  int           rx_beat[N_VC];
  bit           rx_open[N_VC];
  int           rx_key[N_VC];
  longint       last_rsp_cycle;
  longint       first_rsp_cycle;
  longint       rsp_flits;
  int           errors_seen;

  function automatic int key_of(int node, int tag);
    return node * 32 + tag;
  endfunction

  task automatic check_flit();
    rsp_pl_t pl;
    int      key;
    int      v;
    expect_t e;
    pl = rsp_pl_t'(rsp_if.payload);
    v  = int'(rsp_if.vc);
    key = key_of(int'(rsp_if.dst.node), int'(pl.tag));
    if (rsp_if.dst.ep != EP_TILE) $fatal(1, "response to endpoint %0d", rsp_if.dst.ep);
    if (!exp_map.exists(key)) begin
      $fatal(1, "unexpected response to node %0d tag %0d", rsp_if.dst.node, pl.tag);
    end
    e = exp_map[key];
    if (rx_open[v]) begin
      if (rx_key[v] != key) $fatal(1, "beat of another packet inside a wide response");
    end else begin
      rx_beat[v] = 0;
    end
    if (rsp_if.head != (rx_beat[v] == 0)) $fatal(1, "head flag on beat %0d", rx_beat[v]);
    if (rsp_if.tail != (rx_beat[v] == e.beats - 1)) $fatal(1, "tail flag on beat %0d", rx_beat[v]);
    if (int'(pl.beat) != ((e.beats == 4) ? rx_beat[v] : 0)) $fatal(1, "beat index %0d", pl.beat);
    if (pl.status != e.status) begin
      $fatal(1, "node %0d tag %0d op %s: status %0d, expected %0d", e.dst.node, e.tag, e.op.name(),
             pl.status, e.status);
    end
    for (int b = 0; b < 16; b++) begin
      if (e.cmp[rx_beat[v]][b] && pl.data[b*8+:8] !== e.data[rx_beat[v]][b*8+:8]) begin
        $fatal(1, "node %0d tag %0d op %s row %0d beat %0d byte %0d: %h, expected %h", e.dst.node,
               e.tag, e.op.name(), e.row, rx_beat[v], b, pl.data[b*8+:8],
               e.data[rx_beat[v]][b*8+:8]);
      end
    end
    if (pl.status == ST_ERR) errors_seen++;
    if (rsp_if.tail) begin
      if (e.seq != next_seq[e.stream]) begin
        $fatal(1, "stream %0d response %0d, expected %0d", e.stream, e.seq, next_seq[e.stream]);
      end
      next_seq[e.stream]++;
      exp_map.delete(key);
      tag_busy[e.dst.node][e.tag] = 1'b0;
      rx_open[v] = 1'b0;
    end else begin
      rx_open[v] = 1'b1;
      rx_key[v]  = key;
      rx_beat[v]++;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_req) begin
      rsp_if.credit <= '0;
      for (int v = 0; v < N_VC; v++) begin
        sink_count[v] = 0;
        rx_open[v]    = 1'b0;
      end
    end else begin
      logic [N_VC-1:0] credit;
      credit = '0;
      if (rsp_if.valid && rst_n) begin
        if (sink_count[rsp_if.vc] >= VC_DEPTH) $fatal(1, "response flit without credit");
        sink_count[rsp_if.vc]++;
        check_flit();
        // Sampled at the end of the cycle it was valid in
        if (first_rsp_cycle < 0) first_rsp_cycle = cycle - 1;
        last_rsp_cycle = cycle - 1;
        rsp_flits++;
      end
      for (int v = 0; v < N_VC; v++) begin
        if (sink_count[v] > 0 && $urandom_range(99) < sink_pct) begin
          sink_count[v]--;
          credit[v] = 1'b1;
        end
      end
      rsp_if.credit <= credit;
    end
  end

  // Watchdogs: total cycles and cycles without a response while one is owed
  longint quiet;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
    if (exp_map.size() == 0 || rsp_if.valid) quiet <= 0;
    else quiet <= quiet + 1;
    if (quiet > STALL_MAX) $fatal(1, "no response for %0d cycles, %0d owed", quiet, exp_map.size());
  end

  // ==========================================================================
  // Request generation
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // The sources and rows of stream 1 are kept apart from those of stream 0,
  // so the order in which the driver mixes their packets changes no result.
  task automatic send(op_e op, size_e size, int row, int offset, int src, int part,
                      logic [511:0] wdata, logic [63:0] wmask, int stream = 0);
    req_head_t    hd;
    int           tag;
    int           nflits;
    int           chunk;
    expect_t      e;
    tflit_t       f;
    dest_t        sdst;

    // Wait for a free tag and bounded driver backlog
    tag = -1;
    while (tag < 0) begin
      for (int t = 0; t < 32; t++) begin
        if (!tag_busy[src][t]) begin
          tag = t;
          break;
        end
      end
      if (tag < 0 || (drv_q0.size() + drv_q1.size()) > 40) begin
        tag = -1;
        @(posedge clk);
      end
    end
    tag_busy[src][tag] = 1'b1;
    sdst = '{node: NODE_W'(src), ep: EP_TILE};

    hd       = '0;
    hd.op    = op;
    hd.size  = size;
    hd.addr  = NET_ADDR_W'({row[BANK_ROW_W-1:0], offset[WORD_OFS_W-1:0]});
    hd.src   = sdst;
    hd.tag   = tag[TAG_W-1:0];
    hd.part  = part[PART_W-1:0];
    hd.epoch = ctrl_if.cfg.epoch;

    nflits = int'(req_data_flits(op, size));
    chunk  = offset / 16;

    e        = model.access(op, size, row, offset, sdst, tag[TAG_W-1:0], part, wdata, wmask);
    e.stream = stream;
    e.seq    = sent_seq[stream]++;
    exp_map[key_of(src, tag)] = e;

    f.head         = 1'b1;
    f.tail         = (nflits == 0);
    f.payload.mask = '0;
    f.payload.data = hd;
    if (stream == 0) drv_q0.push_back(f);
    else drv_q1.push_back(f);
    for (int k = 0; k < nflits; k++) begin
      int c;
      c              = (nflits == 1) ? chunk : k;
      f.head         = 1'b0;
      f.tail         = (k == nflits - 1);
      f.payload.mask = wmask[c*16+:16];
      f.payload.data = wdata[c*128+:128];
      if (stream == 0) drv_q0.push_back(f);
      else drv_q1.push_back(f);
    end
  endtask

  function automatic logic [511:0] rand_word();
    logic [511:0] w;
    for (int i = 0; i < 16; i++) w[i*32+:32] = $urandom();
    return w;
  endfunction

  function automatic logic [63:0] access_mask(size_e size, int offset);
    int n;
    int base;
    n    = 1 << int'(size);
    base = offset & ~(n - 1);
    return (n == 64) ? '1 : (((64'd1 << n) - 1) << base);
  endfunction

  // Plain requests of the current owner
  task automatic rd(int row, int offset, size_e size, int src = 0, int stream = 0);
    send(OP_READ, size, row, offset, src, model.owner, '0, '0, stream);
  endtask

  task automatic wr(int row, int offset, size_e size, logic [511:0] data, int src = 0,
                    int stream = 0);
    send(OP_WRITE, size, row, offset, src, model.owner, data, access_mask(size, offset), stream);
  endtask

  task automatic wr_masked(int row, logic [511:0] data, logic [63:0] mask, int src = 0);
    send(OP_WRITE, SZ_64, row, 0, src, model.owner, data, mask);
  endtask

  task automatic amo(op_e op, int row, int offset, size_e size, logic [511:0] data, int src = 0,
                     int stream = 0);
    send(op, size, row, offset, src, model.owner, data, access_mask(size, offset), stream);
  endtask

  task automatic wait_idle();
    while (drv_q0.size() != 0 || drv_q1.size() != 0 || exp_map.size() != 0) @(posedge clk);
    wait_cycles(4);
  endtask

  // ==========================================================================
  // Common steps
  // ==========================================================================
  int rows[$];

  task automatic pick_rows(int n);
    rows.delete();
    // Spread over every macro row, with neighbours for adjacent-word cases
    for (int i = 0; i < n; i++) begin
      int r;
      r = ((i % 8) * 256) + (i / 8) + ((i % 3 == 0) ? 255 - (i / 8) * 2 : 0);
      rows.push_back(r % ROWS);
    end
  endtask

  task automatic preload(int src = 0);
    foreach (rows[i]) wr(rows[i], 0, SZ_64, rand_word(), src);
  endtask

  task automatic readback();
    foreach (rows[i]) rd(rows[i], 0, SZ_64);
    wait_idle();
  endtask

  task automatic do_reset(int n);
    rst_req = 1'b1;
    wait_cycles(n);
    rst_req = 1'b0;
  endtask

  task automatic set_cfg(bit owned, int owner, bit wait_ack = 1'b1);
    bank_cfg_t c;
    c       = ctrl_if.cfg;
    c.owned = owned;
    c.owner = owner[PART_W-1:0];
    c.epoch = c.epoch + 1'b1;
    ctrl_if.cfg = c;
    model.set_cfg(owned, owner);
    if (wait_ack) begin
      int n;
      n = 0;
      while (ctrl_if.ack_epoch != c.epoch) begin
        @(posedge clk);
        n++;
        if (n > 32) $fatal(1, "epoch %0d not acknowledged", c.epoch);
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_smem_tests.svh"

  // ==========================================================================
  // Main
  // ==========================================================================
  string test;
  int    seed;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "smem_opcodes";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model           = new();
    gap_pct         = 0;
    sink_pct        = 100;
    cycle           = 0;
    quiet           = 0;
    first_rsp_cycle = -1;
    rsp_flits       = 0;
    errors_seen     = 0;
    head_in_cycle   = 0;
    next_seq        = '{0, 0};
    sent_seq        = '{0, 0};
    foreach (tag_busy[n, t]) tag_busy[n][t] = 1'b0;
    ctrl_if.cfg     = '{owned: 1'b1, owner: '0, epoch: '0};
    req_if.valid    = 1'b0;
    rsp_if.credit   = '0;
    rst_req         = 1'b1;
    wait_cycles(5);
    rst_req = 1'b0;
    wait_cycles(2);

    case (test)
      "smem_opcodes":      t_opcodes();
      "smem_hazards":      t_hazards();
      "smem_lrsc":         t_lrsc();
      "smem_owner":        t_owner();
      "smem_owner_change": t_owner_change();
      "smem_owner_change_full": t_owner_change_full();
      "smem_backpressure": t_backpressure();
      "smem_reset":        t_reset();
      "smem_random":       t_random();
      "smem_throughput":   t_throughput();
      default:             $fatal(1, "unknown test %s", test);
    endcase

    wait_idle();
    $display("%s: %0d cycles, %0d response flits, %0d error responses", test, cycle, rsp_flits,
             errors_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
