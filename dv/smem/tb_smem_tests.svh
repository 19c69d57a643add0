// ============================================================================
// tb_smem_tests.svh : Shared-memory bank test sequences
// ============================================================================

  localparam op_e AMO_OPS[9] = '{OP_AMOSWAP, OP_AMOADD, OP_AMOXOR, OP_AMOAND, OP_AMOOR,
                                 OP_AMOMIN, OP_AMOMAX, OP_AMOMINU, OP_AMOMAXU};

  // Operand with interesting signs in both 32-bit halves
  function automatic logic [511:0] amo_word(int pick);
    logic [511:0] w;
    w = rand_word();
    case (pick % 4)
      0: for (int i = 0; i < 16; i++) w[i*32+:32] = 32'h8000_0000 + i;
      1: for (int i = 0; i < 16; i++) w[i*32+:32] = 32'h7fff_fff0 - i;
      2: for (int i = 0; i < 16; i++) w[i*32+:32] = 32'hffff_ffff;
      default: ;
    endcase
    return w;
  endfunction

  // ==========================================================================
  // Random request on stream 0 (sources 0-11, first half of the rows) or
  // stream 1 (sources 12-15, second half)
  // ==========================================================================
  task automatic rand_op(int stream, int nrows);
    int    src;
    int    row;
    int    pick;
    int    offset;
    size_e size;
    int    half;
    half   = nrows / 2;
    src    = (stream == 0) ? $urandom_range(11) : 12 + $urandom_range(3);
    row    = (stream == 0) ? rows[$urandom_range(half - 1)] : rows[half + $urandom_range(half - 1)];
    pick   = $urandom_range(99);
    if (pick < 30) begin
      size   = size_e'($urandom_range(6));
      offset = $urandom_range(63) & ~((1 << int'(size)) - 1);
      rd(row, offset, size, src, stream);
    end else if (pick < 55) begin
      size   = size_e'($urandom_range(6));
      offset = $urandom_range(63) & ~((1 << int'(size)) - 1);
      if (size == SZ_64 && $urandom_range(1)) begin
        logic [63:0] mask;
        mask = {$urandom(), $urandom()};
        send(OP_WRITE, SZ_64, row, 0, src, model.owner, rand_word(), mask, stream);
      end else begin
        wr(row, offset, size, rand_word(), src, stream);
      end
    end else if (pick < 75) begin
      size   = $urandom_range(1) ? SZ_8 : SZ_4;
      offset = $urandom_range(63) & ~((1 << int'(size)) - 1);
      amo(AMO_OPS[$urandom_range(8)], row, offset, size, amo_word($urandom_range(7)), src, stream);
    end else if (pick < 88) begin
      size   = $urandom_range(1) ? SZ_8 : SZ_4;
      offset = $urandom_range(63) & ~((1 << int'(size)) - 1);
      send(OP_LR, size, row, offset, src, model.owner, '0, '0, stream);
    end else begin
      size   = $urandom_range(1) ? SZ_8 : SZ_4;
      offset = $urandom_range(63) & ~((1 << int'(size)) - 1);
      amo(OP_SC, row, offset, size, rand_word(), src, stream);
    end
  endtask

  // ==========================================================================
  // smem_opcodes
  // ==========================================================================
  task automatic t_opcodes();
    pick_rows(16);
    preload();

    // Reads of every size at every aligned offset
    for (int s = 0; s <= 6; s++) begin
      for (int o = 0; o < 64; o += (1 << s)) rd(rows[s], o, size_e'(s));
    end

    // Writes of every size, then read back narrow and wide
    for (int s = 0; s <= 6; s++) begin
      for (int o = 0; o < 64; o += (1 << s) * 3) begin
        wr(rows[7], o, size_e'(s), rand_word());
        rd(rows[7], o & ~15, SZ_16);
      end
      rd(rows[7], 0, SZ_64);
    end

    // Partial and full masks on four-flit writes
    for (int i = 0; i < 8; i++) begin
      wr_masked(rows[8], rand_word(), {$urandom(), $urandom()});
      rd(rows[8], 0, SZ_32);
    end
    wr_masked(rows[8], rand_word(), '0);
    wr_masked(rows[8], rand_word(), '1);
    rd(rows[8], 0, SZ_64);

    // Every AMO in both sizes, low and high halves, several operands
    foreach (AMO_OPS[i]) begin
      for (int k = 0; k < 4; k++) begin
        amo(AMO_OPS[i], rows[9], 8 * k + 4 * (k % 2), SZ_4, amo_word(k));
        amo(AMO_OPS[i], rows[10], 8 * (k + 2), SZ_8, amo_word(k + 1));
        rd(rows[9], 0, SZ_64);
        rd(rows[10], 0, SZ_64);
      end
    end

    // LR and SC in both sizes
    send(OP_LR, SZ_4, rows[11], 12, 2, model.owner, '0, '0);
    amo(OP_SC, rows[11], 12, SZ_4, rand_word(), 2);
    amo(OP_SC, rows[11], 12, SZ_4, rand_word(), 2);
    send(OP_LR, SZ_8, rows[11], 40, 3, model.owner, '0, '0);
    amo(OP_SC, rows[11], 40, SZ_8, rand_word(), 3);
    amo(OP_SC, rows[11], 40, SZ_8, rand_word(), 3);
    rd(rows[11], 0, SZ_64);

    // Malformed requests are answered with an error and change nothing
    amo(OP_AMOADD, rows[12], 0, SZ_2, rand_word());
    send(OP_LR, SZ_16, rows[12], 0, 1, model.owner, '0, '0);
    send(op_e'(5'd20), SZ_8, rows[12], 0, 1, model.owner, rand_word(), '1);
    rd(rows[12], 0, SZ_64);

    wait_idle();
    readback();
  endtask

  // ==========================================================================
  // smem_hazards
  // ==========================================================================
  task automatic t_hazards();
    pick_rows(8);
    // Three neighbouring words in one macro and across a macro boundary
    rows.push_back(100);
    rows.push_back(101);
    rows.push_back(102);
    rows.push_back(255);
    rows.push_back(256);
    preload();
    wait_idle();

    for (int pass = 0; pass < 2; pass++) begin
      sink_pct = (pass == 0) ? 100 : 25;

      // Same word, back to back
      for (int i = 0; i < 12; i++) amo(OP_AMOADD, 100, 8, SZ_8, amo_word(3), i);
      rd(100, 8, SZ_8);
      for (int i = 0; i < 6; i++) begin
        wr(100, 16 + i, SZ_1, rand_word(), i);
        rd(100, 16, SZ_16, i);
        amo(OP_AMOXOR, 100, 16, SZ_4, rand_word(), i);
        rd(100, 0, SZ_64, i);
      end

      // Full write against a read-modify-write of the same word
      amo(OP_AMOSWAP, 101, 0, SZ_8, rand_word(), 1);
      wr(101, 0, SZ_64, rand_word(), 2);
      rd(101, 0, SZ_64, 3);
      wr(101, 0, SZ_64, rand_word(), 2);
      amo(OP_AMOMAX, 101, 32, SZ_4, amo_word(0), 1);
      rd(101, 32, SZ_4, 3);

      // Adjacent words interleaved
      for (int i = 0; i < 8; i++) begin
        amo(OP_AMOADD, 100 + (i % 3), 0, SZ_8, amo_word(i), i);
        rd(101 - (i % 2), 0, SZ_8, i);
        wr(102 - (i % 3), 48, SZ_16, rand_word(), i);
        amo(OP_AMOMINU, 255 + (i % 2), 60, SZ_4, amo_word(i), i);
        rd(256 - (i % 2), 0, SZ_64, i);
      end

      // Random burst over the five words
      for (int i = 0; i < 200; i++) begin
        int          r;
        int          p;
        int          o;
        r = rows[8 + $urandom_range(4)];
        p = $urandom_range(5);
        o = $urandom_range(7) * 8;
        case (p)
          0: rd(r, o, SZ_8, $urandom_range(11));
          1: rd(r, 0, SZ_64, $urandom_range(11));
          2: wr(r, o, SZ_8, rand_word(), $urandom_range(11));
          3: wr_masked(r, rand_word(), {$urandom(), $urandom()}, $urandom_range(11));
          4: amo(AMO_OPS[$urandom_range(8)], r, o, SZ_8, amo_word(i), $urandom_range(11));
          default: amo(AMO_OPS[$urandom_range(8)], r, o + 4, SZ_4, amo_word(i), $urandom_range(11));
        endcase
      end
      wait_idle();
    end
    readback();
  endtask

  // ==========================================================================
  // smem_lrsc
  // ==========================================================================
  task automatic lr(int src, int row, int offset = 0, size_e size = SZ_8);
    send(OP_LR, size, row, offset, src, model.owner, '0, '0);
  endtask

  task automatic sc(int src, int row, int offset = 0, size_e size = SZ_8);
    amo(OP_SC, row, offset, size, rand_word(), src);
  endtask

  task automatic t_lrsc();
    int a;
    int b;
    pick_rows(8);
    preload();
    a = rows[2];
    b = rows[3];

    // SC without LR fails, LR then SC succeeds once
    sc(1, a);
    lr(1, a);
    sc(1, a);
    sc(1, a);

    // A write by another tile breaks both reservations
    lr(1, a);
    lr(2, a, 8, SZ_4);
    wr(a, 32, SZ_2, rand_word(), 3);
    sc(1, a);
    sc(2, a, 8, SZ_4);

    // A successful SC clears the other tiles' reservations on the word
    lr(1, a);
    lr(2, a);
    sc(1, a, 16);
    sc(2, a);

    // AMO by another tile breaks it, a write to the next word does not
    lr(4, a);
    amo(OP_AMOOR, a, 0, SZ_4, rand_word(), 5);
    sc(4, a);
    lr(4, a);
    wr(a + 1, 0, SZ_8, rand_word(), 5);
    sc(4, a);

    // A second LR moves the reservation; an SC elsewhere drops it
    lr(5, a);
    lr(5, b);
    sc(5, a);
    lr(5, a);
    sc(5, b);
    sc(5, a);

    // The tile's own write clears its reservation
    lr(6, b, 4, SZ_4);
    wr(b, 0, SZ_64, rand_word(), 6);
    sc(6, b, 4, SZ_4);

    // Epoch change with the same owner keeps reservations
    lr(7, a);
    wait_idle();
    set_cfg(1'b1, 0);
    sc(7, a);

    // Owner change clears them
    lr(7, a);
    lr(8, b);
    wait_idle();
    set_cfg(1'b1, 2);
    sc(7, a);
    sc(8, b);
    lr(8, b);
    sc(8, b);

    // Random interleaving of six tiles on three words
    for (int i = 0; i < 600; i++) begin
      int s;
      int r;
      int p;
      s = 1 + $urandom_range(5);
      r = rows[2 + $urandom_range(2)];
      p = $urandom_range(9);
      if (p < 4) lr(s, r, $urandom_range(7) * 8);
      else if (p < 8) sc(s, r, $urandom_range(7) * 8);
      else if (p == 8) wr(r, $urandom_range(15) * 4, SZ_4, rand_word(), s);
      else rd(r, 0, SZ_64, s);
      if ($urandom_range(49) == 0) wait_idle();
    end
    wait_idle();
    readback();
  endtask

  // ==========================================================================
  // smem_owner
  // ==========================================================================
  task automatic foreign(op_e op, int row, int part, int src = 1);
    size_e size;
    size = (op == OP_READ || op == OP_WRITE) ? SZ_64 : SZ_8;
    send(op, size, row, 8, src, part, rand_word(), (op == OP_WRITE) ? '1 : 64'hff00);
  endtask

  task automatic t_owner();
    int errs;
    pick_rows(8);
    preload();
    wait_idle();

    // Foreign partition: every opcode answered with an error, no effect
    lr(3, rows[1], 8);
    errs = errors_seen;
    foreach (AMO_OPS[i]) foreign(AMO_OPS[i], rows[1], 4);
    foreign(OP_READ, rows[1], 4);
    foreign(OP_WRITE, rows[1], 7);
    foreign(OP_LR, rows[1], 1, 4);
    foreign(OP_SC, rows[1], 1, 3);
    rd(rows[1], 0, SZ_64);
    sc(3, rows[1], 8);
    wait_idle();
    if (errors_seen - errs != 13) $fatal(1, "%0d error responses, expected 13", errors_seen - errs);

    // Errors between accepted writes
    for (int i = 0; i < 20; i++) begin
      wr(rows[2], (i % 8) * 8, SZ_8, rand_word(), i % 12);
      foreign(OP_WRITE, rows[2], 1 + (i % 7));
      amo(OP_AMOADD, rows[2], 0, SZ_8, rand_word(), i % 12);
    end
    wait_idle();

    // Not owned: everything is refused
    set_cfg(1'b0, 0);
    errs = errors_seen;
    rd(rows[3], 0, SZ_64);
    wr(rows[3], 0, SZ_64, rand_word());
    amo(OP_AMOADD, rows[3], 0, SZ_4, rand_word());
    wait_idle();
    if (errors_seen - errs != 3) $fatal(1, "unowned bank answered without an error");

    // New owner: its requests pass, the old owner's fail
    set_cfg(1'b1, 3);
    wr(rows[3], 0, SZ_64, rand_word());
    foreign(OP_READ, rows[3], 0);
    rd(rows[3], 0, SZ_64);

    // Owner change clears reservations
    lr(5, rows[4]);
    wait_idle();
    set_cfg(1'b1, 6);
    sc(5, rows[4]);

    // Epoch changes with the same owner while requests are queued
    sink_pct = 30;
    for (int i = 0; i < 300; i++) begin
      rand_op(0, 8);
      if (i % 40 == 0) set_cfg(1'b1, 6, 1'b0);
    end
    sink_pct = 100;
    wait_idle();
    if (ctrl_if.ack_epoch != ctrl_if.cfg.epoch) $fatal(1, "last epoch not acknowledged");
    readback();
  endtask

  // ==========================================================================
  // smem_owner_change
  // ==========================================================================
  // Requests of the old owner wait in the header queue behind held responses
  // while the owner changes. They complete under the old owner. Requests
  // that arrive after the change are refused, and reservations are cleared.
  task automatic t_owner_change();
    int           errs;
    int           queued;
    int           late;
    logic [511:0] data;
    pick_rows(8);
    set_cfg(1'b1, 6);
    preload();
    wait_idle();

    for (int round = 0; round < 4; round++) begin
      // Reservation taken under the old owner
      lr(9, rows[7]);
      wait_idle();

      // Fill the bank with old-owner requests while responses are held
      sink_pct = 0;
      for (int i = 0; i < 4; i++) rd(rows[i], 0, SZ_64, i);
      wr(rows[4], 0, SZ_64, rand_word(), 4);
      amo(OP_AMOADD, rows[5], 8, SZ_8, rand_word(), 5);
      wr(rows[6], 16, SZ_16, rand_word(), 6);
      for (int i = 0; i < 5; i++) rd(rows[i], 16 * (i % 4), SZ_16, 7 + i);
      while (drv_q0.size() != 0 || drv_q1.size() != 0) @(posedge clk);
      wait_cycles(8);
      queued = int'(dut.u_ingress.u_hdr_q.count_o);
      if (queued < 4) $fatal(1, "only %0d requests queued at the owner change", queued);

      // Owner change while they wait
      set_cfg(1'b1, round % 2 == 0 ? 2 : 6 - round);
      if (int'(dut.u_ingress.u_hdr_q.count_o) == 0) $fatal(1, "queue drained before the change");

      // Late requests of the old owner are refused
      errs = errors_seen;
      late = 0;
      for (int i = 0; i < 3; i++) begin
        send(OP_READ, SZ_64, rows[i], 0, 12 + i, 6, '0, '0);
        late++;
      end
      send(OP_WRITE, SZ_64, rows[3], 0, 15, 6, rand_word(), '1);
      late++;
      send(OP_SC, SZ_8, rows[7], 0, 9, 6, rand_word(), 64'hff);
      late++;

      // The new owner's SC finds the reservation cleared
      sc(9, rows[7]);
      data = rand_word();
      wr(rows[0], 0, SZ_64, data, 1);
      sink_pct = 100;
      wait_idle();
      if (errors_seen - errs != late) begin
        $fatal(1, "round %0d: %0d error responses, expected %0d", round, errors_seen - errs, late);
      end
      readback();
      set_cfg(1'b1, 6);
    end
  endtask

  // Same with the header queue full, so that later heads of the old owner
  // wait in the request flit buffer when the owner changes
  task automatic t_owner_change_full();
    int errs;
    int in_buffer;
    pick_rows(8);
    set_cfg(1'b1, 6);
    preload();
    wait_idle();

    sink_pct  = 0;
    in_buffer = 0;
    for (int i = 0; i < 40 && in_buffer < 2; i++) begin
      rd(rows[i % 8], 16 * (i % 4), SZ_16, i % 4);
      wait_cycles(4);
      in_buffer = int'(dut.u_ingress.u_buf.count_o);
    end
    wait_cycles(8);
    in_buffer = int'(dut.u_ingress.u_buf.count_o);
    if (int'(dut.u_ingress.u_hdr_q.count_o) != jv_smem_pkg::HDR_DEPTH || in_buffer == 0) begin
      $fatal(1, "header queue %0d, flit buffer %0d at the owner change",
             dut.u_ingress.u_hdr_q.count_o, in_buffer);
    end

    set_cfg(1'b1, 2);
    errs = errors_seen;
    send(OP_READ, SZ_64, rows[0], 0, 12, 6, '0, '0);
    rd(rows[1], 0, SZ_64, 13);
    sink_pct = 100;
    wait_idle();
    if (errors_seen - errs != 1) begin
      $fatal(1, "%0d error responses, expected 1", errors_seen - errs);
    end
    readback();
  endtask

  // ==========================================================================
  // smem_backpressure
  // ==========================================================================
  bit hdr_full_seen;
  bit vc1_rsp_seen;

  always @(posedge clk) begin
    if (dut.u_ingress.u_hdr_q.count_o == 5'(jv_smem_pkg::HDR_DEPTH)) hdr_full_seen <= 1'b1;
    if (rsp_if.valid && rsp_if.vc) vc1_rsp_seen <= 1'b1;
  end

  task automatic t_backpressure();
    pick_rows(16);
    preload();
    wait_idle();
    hdr_full_seen = 1'b0;

    // Stopped sink: the bank fills its response slots, then its header
    // queue, then holds every request credit
    sink_pct = 0;
    for (int i = 0; i < 40; i++) rd(rows[i % 8], (i % 4) * 16, SZ_8, i % 12);
    wait_cycles(200);
    if (!hdr_full_seen) $fatal(1, "input queue never filled");
    if (drv_credit[0] != 0 || drv_q0.size() == 0) $fatal(1, "request input not stalled");
    if (dut.u_egress.u_rsp_q.count_o != 3'(jv_smem_pkg::RSP_DEPTH)) begin
      $fatal(1, "response queue not full");
    end

    // Slow sink, fast source: the input queue fills and credits stop
    for (int phase = 0; phase < 4; phase++) begin
      sink_pct = (phase % 2 == 0) ? 5 : 60;
      gap_pct  = (phase < 2) ? 0 : 40;
      for (int i = 0; i < 400; i++) begin
        rand_op($urandom_range(3) == 0, 16);
      end
    end
    wait_idle();
    if (!vc1_rsp_seen) $fatal(1, "no response used VC 1");
    sink_pct = 100;
    gap_pct  = 0;
    readback();
  endtask

  // ==========================================================================
  // smem_reset
  // ==========================================================================
  // Requests lost in a reset may or may not have been performed, so the
  // model forgets the rows they could have written.
  task automatic reset_flush(int n);
    rst_req = 1'b1;
    wait_cycles(2);
    foreach (exp_map[k]) if (exp_map[k].modifies) model.forget_row(exp_map[k].row);
    exp_map.delete();
    drv_q0.delete();
    drv_q1.delete();
    foreach (tag_busy[s, t]) tag_busy[s][t] = 1'b0;
    next_seq = '{0, 0};
    sent_seq = '{0, 0};
    model.clear_resv();
    wait_cycles(n);
  endtask

  task automatic t_reset();
    pick_rows(16);
    preload();
    wait_idle();
    sink_pct = 40;
    for (int round = 0; round < 6; round++) begin
      int stop_at;
      stop_at = 50 + $urandom_range(300);
      fork
        begin
          for (int i = 0; i < 400; i++) rand_op($urandom_range(3) == 0, 16);
        end
        begin
          wait_cycles(stop_at);
        end
      join_any
      disable fork;
      reset_flush(2 + $urandom_range(8));

      // Queued now, so it is on the link in the first cycle out of reset
      if (round % 2 == 0) rd(rows[0], 0, SZ_64);
      else wr(rows[round], 0, SZ_64, rand_word());
      rst_req = 1'b0;
      wait_cycles(3);
      if (first_after_release != release_cycle) begin
        $fatal(1, "first request in cycle %0d, reset ended in cycle %0d", first_after_release,
               release_cycle);
      end
      for (int i = 0; i < 100; i++) rand_op($urandom_range(3) == 0, 16);
      wait_idle();
    end
    sink_pct = 100;
    readback();
  endtask

  // ==========================================================================
  // smem_random
  // ==========================================================================
  task automatic t_random();
    pick_rows(24);
    preload();
    wait_idle();
    for (int block = 0; block < 10; block++) begin
      gap_pct  = $urandom_range(50);
      sink_pct = 10 + $urandom_range(90);
      for (int i = 0; i < 400; i++) rand_op($urandom_range(4) == 0, 24);
      if (block == 5) set_cfg(1'b1, 0, 1'b0);
    end
    wait_idle();
    sink_pct = 100;
    readback();
  endtask

  // ==========================================================================
  // smem_throughput
  // ==========================================================================
  task automatic t_throughput();
    longint start;
    longint flits;
    longint span;
    longint latency;
    pick_rows(8);
    preload();
    wait_idle();

    // Unloaded read latency, link input to response head at the output
    for (int s = 3; s <= 6; s += 3) begin
      first_rsp_cycle = -1;
      rd(rows[1], 0, size_e'(s));
      wait_idle();
      latency = first_rsp_cycle - head_in_cycle;
      $display("unloaded %0d-byte read: response head %0d cycles after the request head",
               1 << s, latency);
      if (latency > 3) $fatal(1, "read latency %0d cycles", latency);
    end

    // Back-to-back 64-byte reads
    first_rsp_cycle = -1;
    start = rsp_flits;
    for (int i = 0; i < 256; i++) rd(rows[i % 8], 0, SZ_64, i % 12);
    wait_idle();
    flits = rsp_flits - start;
    span  = last_rsp_cycle - first_rsp_cycle + 1;
    $display("64-byte reads: %0d flits in %0d cycles, %0.3f flits per cycle", flits, span,
             real'(flits) / real'(span));
    if (flits != 1024 || span != flits) $fatal(1, "response port not busy every cycle");
  endtask
