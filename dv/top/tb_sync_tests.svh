// ============================================================================
// tb_sync_tests.svh : Barrier and mailbox tests
// ============================================================================

    // =========================================================================
    // Synchronization unit
    // =========================================================================

    static task automatic host_send(int mbox, logic [31:0] high, logic [31:0] low,
                                    logic [1:0] want = AXI_OKAY);
      reg_write(MBOX_TX_HI, high);
      reg_write(MBOX_DATA + REG_AW'(8 * mbox), low, want);
    endtask

    // Sends one word, retrying while the mailbox holds eight
    static task automatic host_send_wait(int mbox, logic [31:0] high, logic [31:0] low);
      logic [1:0]      resp;
      longint unsigned start;
      start = cycle;
      do begin
        reg_write(MBOX_TX_HI, high);
        u_host.write(MBOX_DATA + REG_AW'(8 * mbox), low, resp);
      end while (resp != AXI_OKAY && cycle - start < 20000);
      if (resp != AXI_OKAY) fail($sformatf("mailbox %0d stays full for 20000 cycles", mbox));
    endtask

    // Receives one word, retrying while the mailbox is empty
    static task automatic host_receive(int mbox, output logic [63:0] word, input int unsigned limit);
      logic [31:0]     low;
      logic [31:0]     high;
      logic [1:0]      resp;
      longint unsigned start;
      start = cycle;
      do begin
        u_host.read(MBOX_DATA + REG_AW'(8 * mbox), low, resp);
      end while (resp != AXI_OKAY && cycle - start < limit);
      if (resp != AXI_OKAY) begin
        fail($sformatf("host receive from mailbox %0d: nothing in %0d cycles", mbox, limit));
        word = '0;
        return;
      end
      reg_read(MBOX_RX_HI, high);
      word = {high, low};
    endtask

    static function automatic logic [63:0] host_word(int mbox, int number);
      return {8'(HOST_SENDER), 8'(mbox % 4), 48'(number)};
    endfunction

    // Barriers at every partition size of one tile, two, four and up to half
    // the array, and a last partition of one tile. Partition p holds the banks
    // of its own tiles.
    static task automatic test_sync_barrier_sizes();
      longint unsigned cycles;
      int              part_of[N_TILES];
      int              first;
      int              size;
      int              part;
      begin_part_test("top_reconfig");
      first = 0;
      size  = 1;
      part  = 0;
      while (first < N_TILES) begin
        if (first + size >= N_TILES) size = N_TILES - first;
        part_define(part, 1'b1, $clog2(size), bank_run(first, size), tile_run(first, size));
        for (int t = first; t < first + size; t++) part_of[t] = part;
        first += size;
        size = (first + 2 * size < N_TILES) ? 2 * size : 1;
        part++;
      end
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, MODE_BARRIER, part_of[t] % 4, BARRIER_ROUNDS, $urandom_range(40), 1);
      end
      start_roles('1);
      wait_progress('1, BARRIER_ROUNDS - 1, 200000, "barrier rounds");
      for (int t = 0; t < N_TILES; t++) begin
        if (role_word(t, R_RESULT) != BARRIER_ROUNDS) begin
          fail($sformatf("tile %0d last generation %0d, expected %0d", t, role_word(t, R_RESULT),
                         BARRIER_ROUNDS));
        end
      end
      tile_mask = '1;
      wait_tohost();
      finish_part_test();
    endtask

    // Mailboxes between tiles and with the host. The 2x2 build has room for
    // one pair per half and no two-sender case.
    static task automatic test_sync_mbox();
      localparam int WORDS     = 24;
      localparam int HALF      = N_TILES / 2;
      localparam int HOST_PART = N_TILES >= 16 ? 0 : 1;
      localparam int FROM_HOST = N_TILES >= 16 ? 5 : HALF + 1;
      localparam int TO_HOST   = N_TILES >= 16 ? 6 : HALF;
      longint unsigned cycles;
      logic [63:0]     word;
      begin_part_test("top_reconfig");
      part_define(0, 1'b1, NODES_LOG2 - 1, bank_run(0, HALF), tile_run(0, HALF));
      part_define(1, 1'b1, NODES_LOG2 - 1, bank_run(HALF, HALF), tile_run(HALF, HALF));
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      set_role(0, MODE_SEND, 0, WORDS, 3);
      set_role(1, MODE_RECEIVE, 0, WORDS, 17);
      set_role(FROM_HOST, MODE_RECEIVE, 2, WORDS);
      set_role(TO_HOST, MODE_SEND, 3, WORDS);
      if (N_TILES >= 16) begin
        set_role(2, MODE_SEND, 1, WORDS);
        set_role(3, MODE_SEND, 1, WORDS, 9);
        set_role(4, MODE_RECEIVE, 1, 2 * WORDS);
        set_role(HALF, MODE_SEND, 0, WORDS);
        set_role(HALF + 1, MODE_RECEIVE, 0, WORDS);
      end
      start_roles('1);

      // Host to one tile on mailbox 2, another tile to the host on mailbox 3
      for (int i = 0; i < WORDS; i++) begin
        logic [1:0] resp;
        logic [63:0] want;
        want = host_word(2, i);
        do begin
          reg_write(MBOX_TX_HI, want[63:32]);
          u_host.write(MBOX_DATA + REG_AW'(8 * (4 * HOST_PART + 2)), want[31:0], resp);
        end while (resp != AXI_OKAY);
        host_receive(4 * HOST_PART + 3, word, 20000);
        if (word != {8'(TO_HOST), 8'd3, 48'(i)}) begin
          fail($sformatf("host receives %h, expected word %0d of tile %0d", word, i, TO_HOST));
        end
      end
      tile_mask = '1;
      wait_tohost();
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // Release latency of the barrier loads of the tiles of mask: the cycles
    // from the request of the last participant to arrive, at its LSU port,
    // to the last answer of that generation. The barrier loop also reads and
    // writes its control words in DRAM, and those accesses share the system
    // port with every partition, so the time between arrivals is no measure
    // of the synchronization path. The watch ends after the given cycles, or
    // when tile end_tile has made more than above progress if cycles is 0.
    static task automatic barrier_release(logic [N_TILES-1:0] mask, int unsigned cycles,
                                          int end_tile, logic [63:0] above, int unsigned limit,
                                          output longint unsigned worst,
                                          output int unsigned generations);
      longint unsigned issue[N_TILES];
      longint unsigned answer[N_TILES];
      bit              open[N_TILES];
      bit              closed[N_TILES];
      longint unsigned start;
      bit              more;
      worst       = 0;
      generations = 0;
      for (int t = 0; t < N_TILES; t++) begin
        open[t]   = 1'b0;
        closed[t] = 1'b0;
      end
      start = cycle;
      more  = 1'b1;
      while (more) begin
        bit all_closed;
        @(negedge clk);
        all_closed = 1'b1;
        for (int t = 0; t < N_TILES; t++) begin
          bit              waiting;
          longint unsigned since;
          if (!mask[t]) continue;
          waiting = 1'b0;
          since   = 0;
          foreach (model_ref.port_q[t][jv_ref_pkg::PORT_LSU][i]) begin
            jv_ref_pkg::jv_ref_txn txn;
            txn = model_ref.port_q[t][jv_ref_pkg::PORT_LSU][i];
            if (txn.target == jv_ref_pkg::DEST_SYNC && txn.sync_kind == jv_ref_pkg::SYNC_BAR
                && txn.op == OP_READ) begin
              waiting = 1'b1;
              since   = txn.issue_cycle;
            end
          end
          if (waiting && !open[t]) begin
            open[t]   = 1'b1;
            closed[t] = 1'b0;
            issue[t]  = since;
          end else if (!waiting && open[t]) begin
            open[t]   = 1'b0;
            closed[t] = 1'b1;
            answer[t] = model_ref.now_cycle;
          end
          if (!closed[t]) all_closed = 1'b0;
        end

        // Every participant answered since its last request
        if (all_closed) begin
          longint unsigned last_issue;
          longint unsigned last_answer;
          last_issue  = 0;
          last_answer = 0;
          for (int t = 0; t < N_TILES; t++) begin
            if (!mask[t]) continue;
            if (issue[t] > last_issue) last_issue = issue[t];
            if (answer[t] > last_answer) last_answer = answer[t];
            closed[t] = 1'b0;
          end
          if (last_answer > last_issue && last_answer - last_issue > worst) begin
            worst = last_answer - last_issue;
          end
          generations++;
        end

        if (cycles != 0) begin
          more = (cycle - start < cycles);
        end else if ((cycle - start) % 32 == 0) begin
          more = (progress(end_tile) <= above);
          if (more && cycle - start >= limit) begin
            fail($sformatf("release watch: tile %0d progress %0d, not above %0d in %0d cycles",
                           end_tile, progress(end_tile), above, limit));
            more = 1'b0;
          end
        end
      end
    endtask

    // A nearly full mailbox, back-to-back sends and a slow receiver, while
    // another partition runs barriers. The barrier answers of that partition
    // must not wait on the parked send or the full mailbox, so its release
    // latency may grow only by the round-robin turn of the unit's response
    // output, at most N_TILES cycles. The longest gaps between the barrier
    // tiles' responses are printed, not checked, because they include DRAM
    // accesses in the system port's issue order.
    static task automatic test_sync_mbox_backpressure();
      localparam int WORDS           = 48;
      localparam int HALF            = N_TILES / 2;
      localparam int BASE_CYCLES     = 3000;
      localparam int MIN_BASE_GENS   = 5;
      localparam int MIN_DURING_GENS = 100;
      longint unsigned cycles;
      longint unsigned base[N_TILES];
      longint unsigned during[N_TILES];
      longint unsigned release_base;
      longint unsigned release_during;
      int unsigned     gens_base;
      int unsigned     gens_during;
      begin_part_test("top_reconfig");
      part_define(0, 1'b1, NODES_LOG2 - 1, bank_run(0, HALF), tile_run(0, HALF));
      part_define(1, 1'b1, NODES_LOG2 - 1, bank_run(HALF, HALF), tile_run(HALF, HALF));
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, t < HALF ? MODE_IDLE : MODE_BARRIER, 2, 0, 0, 1);
      end
      for (int i = 0; i < 6; i++) host_send(0, host_word(0, i) >> 32, 32'(i));
      set_role(0, MODE_SEND, 0, WORDS);
      set_role(1, MODE_RECEIVE, 0, WORDS + 6, 300);
      start_roles(tile_run(HALF, HALF));
      wait_progress(tile_run(HALF, HALF), 10, 100000, "barriers before the mailbox traffic");
      gap_begin();
      barrier_release(tile_run(HALF, HALF), BASE_CYCLES, 0, 0, 0, release_base, gens_base);
      gap_end(base);

      // The window opens once both mailbox tiles run, so that their program
      // start is left out of it
      start_roles(tile_run(0, 2));
      wait_progress(tile_run(0, 2), 0, 100000, "mailbox tiles start");
      if (progress(0) >= WORDS || progress(1) > 2) fail("mailbox traffic over before the window");
      mbox_fill_max = 0;
      gap_begin();
      barrier_release(tile_run(HALF, HALF), 0, 1, WORDS + 5, 400000, release_during, gens_during);
      gap_end(during);
      $display("tb: mailbox holds up to %0d words in the window", mbox_fill_max);
      if (mbox_fill_max < MBOX_WORDS) fail("mailbox never full while the window is open");
      $display("tb: barrier release %0d cycles at most in %0d generations, %0d in %0d before",
               release_during, gens_during, release_base, gens_base);
      if (gens_base < MIN_BASE_GENS || gens_during < MIN_DURING_GENS) begin
        fail($sformatf("barrier release measured over %0d and %0d generations only", gens_base,
                       gens_during));
      end
      if (release_during > release_base + N_TILES) begin
        fail($sformatf("barrier release takes %0d cycles beside the full mailbox, %0d before",
                       release_during, release_base));
      end
      for (int t = HALF; t < N_TILES; t++) begin
        $display("tb: barrier tile %0d longest gap %0d cycles, %0d before", t, during[t], base[t]);
      end
      stop_barrier_loop(tile_run(HALF, HALF));
      stop_roles();
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // Partitions use barrier 0 and mailbox 0 side by side, with the error
    // cases. At 4x4 the last tile of P1 belongs to no partition. At 2x2 the
    // one tile of P0 takes the error cases in place of its barriers.
    static task automatic test_sync_cross_partition();
      localparam int WORDS     = 16;
      localparam int SENDER    = P1_FIRST;
      localparam int FAULTER   = QUARTER > 1 ? P1_FIRST + 1 : 0;
      localparam int LATE      = P2_FIRST + QUARTER;
      longint unsigned    cycles;
      logic [63:0]        word;
      logic [N_TILES-1:0] p0_barrier;
      logic [N_TILES-1:0] p1_members;
      logic [N_TILES-1:0] early;
      logic [N_TILES-1:0] late;
      p0_barrier = P0_TILES & ~tile_bit(FAULTER);
      p1_members = QUARTER > 1 ? P1_TILES & ~tile_bit(P2_FIRST - 1) : P1_TILES;
      early      = tile_run(P2_FIRST, QUARTER);
      late       = tile_run(LATE, QUARTER);
      begin_part_test("top_reconfig");
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P0_TILES);
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), p1_members);
      part_define(2, 1'b1, QUARTER_LOG2 + 1, bank_run(P2_FIRST, 2 * QUARTER), P2_TILES);
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      for (int t = 0; t < N_TILES; t++) begin
        if (p0_barrier[t]) set_role(t, MODE_BARRIER, 0, BARRIER_ROUNDS, 0, 1);
        if (early[t]) set_role(t, MODE_BARRIER, 0, BARRIER_ROUNDS, 25, 1);
      end
      set_role(SENDER, MODE_SEND, 0, WORDS);
      set_role(LATE, MODE_RECEIVE, 0, WORDS);
      set_role(FAULTER, MODE_FAULTS);
      start_roles(P0_TILES | tile_bit(SENDER) | tile_bit(FAULTER) | early | tile_bit(LATE));

      // The late half of P2 never arrives at barrier 0, yet P0 completes
      // without it, and host words for P2 mailbox 0 never reach P1
      for (int i = 0; i < WORDS; i++) host_send_wait(8, host_word(0, i) >> 32, 32'(i));
      if (p0_barrier != '0) begin
        wait_progress(p0_barrier, BARRIER_ROUNDS - 1, 200000, "P0 barriers");
      end
      repeat (2000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (early[t] && progress(t) != 0) begin
          fail($sformatf("P2 tile %0d passes a barrier without its late half", t));
        end
      end
      for (int i = 0; i < WORDS; i++) begin
        host_receive(4, word, 20000);
        if (word != {8'(SENDER), 8'd0, 48'(i)}) fail($sformatf("P1 mailbox 0 gives %h", word));
      end
      wait (u_dram.tohost_seen[FAULTER]);
      if (role_word(FAULTER, R_RESULT) != 5) begin
        fail($sformatf("tile %0d saw %0d faults", FAULTER, role_word(FAULTER, R_RESULT)));
      end

      // The late half arrives at last and P2 completes its rounds
      wait (u_dram.tohost_seen[LATE]);
      for (int t = LATE; t < N_TILES; t++) set_role(t, MODE_BARRIER, 0, BARRIER_ROUNDS, 0, 1);
      restart_role(LATE);
      start_roles(late & ~tile_bit(LATE));
      tile_mask = 64'(P0_TILES | tile_bit(SENDER) | tile_bit(FAULTER) | P2_TILES);
      wait_tohost();
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // A tile that ended its program loops at its exit, so it is halted first
    static task automatic restart_role(int tile);
      u_dram.tohost_seen[tile] = 1'b0;
      tile_action(tile, TCTRL_HALT, AXI_OKAY, "HALT before a restart");
      wait_status(tile, 32'h3, 4000, "halted before a restart");
      start_tile(tile, 64'(TILE_ADDR_DRAM));
      running[tile] = 1'b1;
    endtask

    // Random layout: each partition runs barriers on all members, or
    // mailbox pairs, and the host sends and takes back words of mailbox 3
    static task automatic test_sync_random();
      longint unsigned    cycles;
      logic [N_TILES-1:0] part_tiles[4];
      int                 parts;
      int                 next_tile;
      int                 host_words[4];
      logic [63:0]        word;
      begin_part_test("top_reconfig");
      parts     = 2 + $urandom_range((N_TILES >= 8 ? 4 : N_TILES / 2) - 2);
      next_tile = 0;
      for (int p = 0; p < parts; p++) begin
        int tiles;
        tiles = (p == parts - 1) ? N_TILES - next_tile : 2 + $urandom_range(N_TILES / parts - 2);
        part_tiles[p] = tile_run(next_tile, tiles);
        part_define(p, 1'b1, 0, 64'(p), part_tiles[p]);
        next_tile += tiles;
      end
      for (int p = parts; p < 4; p++) part_tiles[p] = '0;
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      for (int p = 0; p < parts; p++) begin
        int members[$];
        for (int t = 0; t < N_TILES; t++) if (part_tiles[p][t]) members.push_back(t);
        if ($urandom_range(1)) begin
          int barrier;
          int rounds;
          barrier = $urandom_range(3);
          rounds  = 4 + $urandom_range(12);
          foreach (members[i]) set_role(members[i], MODE_BARRIER, barrier, rounds,
                                        $urandom_range(60), 1);
        end else begin
          for (int i = 0; i + 1 < members.size(); i += 2) begin
            int words;
            int mbox;
            words = 4 + $urandom_range(28);
            mbox  = (i / 2) % 3;
            set_role(members[i], MODE_SEND, mbox, words, $urandom_range(40));
            set_role(members[i+1], MODE_RECEIVE, mbox, words, $urandom_range(80));
            if (mbox != (i / 2)) break;
          end
        end
        host_words[p] = 1 + $urandom_range(MBOX_WORDS - 1);
      end
      start_roles('1);
      for (int p = 0; p < parts; p++) begin
        for (int i = 0; i < host_words[p]; i++) host_send(4 * p + 3, 32'hC0DE_0000 | 32'(p),
                                                          32'(i));
      end
      for (int p = 0; p < parts; p++) begin
        for (int i = 0; i < host_words[p]; i++) begin
          host_receive(4 * p + 3, word, 20000);
          if (word != {32'hC0DE_0000 | 32'(p), 32'(i)}) begin
            fail($sformatf("host receives %h from partition %0d mailbox 3", word, p));
          end
        end
      end
      tile_mask = '1;
      wait_tohost();
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // =========================================================================
    // Barriers across commits
    // =========================================================================
    // The members of P2 but its last park at barrier 0 while the last tile
    // runs traffic. The commit moves the last tile to P1, so the barrier
    // completes at the switch and not before.
    static task automatic test_sync_barrier_leave();
      longint unsigned    cycles;
      logic [N_TILES-1:0] parked;
      parked = P2_TILES & ~tile_bit(LAST_TILE);
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, parked[t] ? MODE_BARRIER : MODE_CHECKED, 0, 1);
      set_role(LAST_TILE, MODE_FREE);
      start_roles('1);
      repeat (4000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t] && progress(t) != 0) begin
          fail($sformatf("tile %0d passes barrier 0 without tile %0d", t, LAST_TILE));
        end
      end
      part_members(2, parked);
      part_members(1, P1_TILES | tile_bit(LAST_TILE));
      commit_watched(PRES_OK, P0_TILES | P1_TILES, cycles);
      wait_progress(parked, 0, 20000, "barrier after the leave");
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t] && role_word(t, R_RESULT) != 1) begin
          fail($sformatf("tile %0d barrier returns %0d", t, role_word(t, R_RESULT)));
        end
      end
      stop_roles();
      finish_part_test();
    endtask

    // The last tile of P1 joins P2 while barrier 0 has no arrivals, and the
    // tile below it joins while the other members but the first joiner wait
    // at barrier 1. Neither barrier completes without the new member.
    static task automatic test_join_barrier();
      localparam int FIRST_JOINER  = P2_FIRST - 1;
      localparam int SECOND_JOINER = P2_FIRST - 2;
      longint unsigned    cycles;
      logic [N_TILES-1:0] members;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      members = P2_TILES | tile_bit(FIRST_JOINER);
      part_members(2, members);
      part_members(1, P1_TILES & ~tile_bit(FIRST_JOINER));
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) if (P2_TILES[t]) set_role(t, MODE_BARRIER, 0, 1);
      start_roles(P2_TILES);
      repeat (4000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (P2_TILES[t] && progress(t) != 0) fail("barrier 0 completes without the first joiner");
      end
      set_role(FIRST_JOINER, MODE_BARRIER, 0, 1);
      start_roles(tile_bit(FIRST_JOINER));
      wait_progress(members, 0, 20000, "barrier 0 with the first joiner");

      // Every member but the first joiner waits at barrier 1 when the second
      // joiner comes in, so the first joiner's arrival must not complete it
      for (int t = 0; t < N_TILES; t++) begin
        if (members[t] && t != FIRST_JOINER) begin
          set_role(t, MODE_BARRIER, 1, 1);
          restart_role(t);
        end
      end
      repeat (2000) @(posedge clk);
      part_members(2, members | tile_bit(SECOND_JOINER));
      part_members(0, P0_TILES & ~tile_bit(SECOND_JOINER));
      part_members(1, P1_TILES & ~tile_bit(FIRST_JOINER) & ~tile_bit(SECOND_JOINER));
      commit(PRES_OK, cycles);
      set_role(FIRST_JOINER, MODE_BARRIER, 1, 1);
      restart_role(FIRST_JOINER);
      repeat (3000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (members[t] && progress(t) != 0) fail("barrier 1 completes without the second joiner");
      end
      set_role(SECOND_JOINER, MODE_BARRIER, 1, 1);
      start_roles(tile_bit(SECOND_JOINER));
      members |= tile_bit(SECOND_JOINER);
      wait_progress(members, 0, 20000, "barrier 1 with the second joiner");
      tile_mask = 64'(members);
      wait_tohost();
      finish_part_test();
    endtask

    // The members of P2 but its last park at barrier 0 and the last has not
    // started. A bank change of P2 drains them by retry within a short drain
    // timeout, or a reset of a parked tile does.
    static task automatic test_drain_barrier(bit reset_parked);
      localparam int RESET_TILE = LAST_TILE - 1;
      longint unsigned    cycles;
      logic [N_TILES-1:0] parked;
      parked = P2_TILES & ~tile_bit(LAST_TILE);
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, P2_TILES[t] ? MODE_BARRIER : MODE_CHECKED, 0, 1);
      end
      start_roles(~tile_bit(LAST_TILE));
      repeat (3000) @(posedge clk);
      reg_write(REG_DRAIN_TIMEOUT, 32'd1000);
      if (reset_parked) begin
        tile_config(RESET_TILE, PWR_ON, 1'b0, 1'b1);
      end else begin
        p2_shrink();
      end
      commit_watched(PRES_OK, P0_TILES | P1_TILES, cycles);
      if (model_ref.n_sync_retry == 0) fail("no parked arrival was answered with retry");
      if (reset_parked) begin
        running[RESET_TILE] = 1'b0;
        start_roles(tile_bit(RESET_TILE));
      end
      repeat (2000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t] && progress(t) != 0) fail($sformatf("barrier completes without tile %0d",
                                                        LAST_TILE));
      end
      start_roles(tile_bit(LAST_TILE));
      wait_progress(P2_TILES, 0, 20000, "barrier after the drain");
      stop_roles();
      finish_part_test();
    endtask

    // A leave races a late arrival: the last tile moves out of P2 and back
    // while every member of P2 loops on barrier 0
    static task automatic test_leave_race();
      longint unsigned cycles;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, P2_TILES[t] ? MODE_BARRIER : MODE_CHECKED, 0, 0);
      end
      start_roles('1);
      wait_progress(P2_TILES, 10, 50000, "barrier loop");
      for (int round = 0; round < 8; round++) begin
        repeat ($urandom_range(200)) @(posedge clk);
        part_members(2, P2_TILES & ~tile_bit(LAST_TILE));
        part_members(1, P1_TILES | tile_bit(LAST_TILE));
        commit(PRES_OK, cycles);
        repeat ($urandom_range(200)) @(posedge clk);
        part_members(2, P2_TILES);
        part_members(1, P1_TILES);
        commit(PRES_OK, cycles);
      end
      expect_progress(P2_TILES, 20000, "barrier loop after the moves");
      $display("tb: %0d sync retries, %0d generations", model_ref.n_sync_retry,
               model_ref.n_generations);
      stop_barrier_loop(P2_TILES);
      stop_roles();
      finish_part_test();
    endtask

    // A drain timeout while the members of P2 but its last are parked at
    // barrier 0: the abort returns them to the barrier and it completes once
    // the last tile arrives
    static task automatic test_drain_timeout_barrier();
      longint unsigned    cycles;
      logic [N_TILES-1:0] parked;
      parked = P2_TILES & ~tile_bit(LAST_TILE);
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, parked[t] ? MODE_BARRIER : MODE_CHECKED, 0, 1);
      set_role(LAST_TILE, MODE_DRAM);
      start_roles('1);
      repeat (3000) @(posedge clk);
      reg_write(REG_DRAIN_TIMEOUT, 32'd300);
      p2_shrink();
      axi_stall_start(2000);
      repeat (50) @(posedge clk);
      commit(PRES_DRAIN_TIMEOUT, cycles);
      wait (!axi_stalled);
      repeat (2000) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t] && progress(t) != 0) fail($sformatf("barrier completes without tile %0d",
                                                        LAST_TILE));
      end
      // The role changes once the DRAM loop has ended, because the loop
      // still writes its progress word until it sees the stop
      u_dram.poke64(role_addr(LAST_TILE, R_STOP), 64'd1);
      wait (u_dram.tohost_seen[LAST_TILE]);
      set_role(LAST_TILE, MODE_BARRIER, 0, 1);
      restart_role(LAST_TILE);
      wait_progress(P2_TILES, 0, 20000, "barrier after the abort");
      for (int t = 0; t < N_TILES; t++) begin
        if (P2_TILES[t] && role_word(t, R_RESULT) != 1) begin
          fail($sformatf("tile %0d barrier returns %0d", t, role_word(t, R_RESULT)));
        end
      end
      stop_roles();
      finish_part_test();
    endtask

    // Ends an open barrier loop of the tiles of mask at one common generation
    // and waits until every loop has returned there. Result minus progress is
    // fixed while a tile stays in its partition. STOP must not be written
    // before the loops have returned, because a tile that reads a count of 0
    // and then STOP leaves early and strands the others at the barrier.
    static task automatic stop_barrier_loop(logic [N_TILES-1:0] mask);
      longint          offset[N_TILES];
      longint          target;
      longint unsigned start;
      bit              done;
      for (int t = 0; t < N_TILES; t++) begin
        if (!mask[t]) continue;
        forever begin
          longint first;
          first = longint'(role_word(t, R_RESULT)) - longint'(progress(t));
          repeat (40) @(posedge clk);
          offset[t] = longint'(role_word(t, R_RESULT)) - longint'(progress(t));
          if (offset[t] == first) break;
        end
      end

      // Target taken and counts written in one time step
      target = 0;
      for (int t = 0; t < N_TILES; t++) begin
        if (mask[t] && longint'(role_word(t, R_RESULT)) > target) begin
          target = longint'(role_word(t, R_RESULT));
        end
      end
      target += 4;
      for (int t = 0; t < N_TILES; t++) begin
        if (mask[t]) u_dram.poke64(role_addr(t, R_COUNT), 64'(target - offset[t]));
      end

      start = cycle;
      do begin
        repeat (32) @(posedge clk);
        done = 1'b1;
        for (int t = 0; t < N_TILES; t++) begin
          if (mask[t] && longint'(progress(t)) != target - offset[t]) done = 1'b0;
        end
      end while (!done && cycle - start < 100000);
      for (int t = 0; t < N_TILES; t++) begin
        if (mask[t] && longint'(role_word(t, R_RESULT)) != target) begin
          fail($sformatf("tile %0d leaves its barrier loop at generation %0d, expected %0d", t,
                         role_word(t, R_RESULT), target));
        end
      end
    endtask

    // =========================================================================
    // Mailbox status, doorbells and array reset
    // =========================================================================
    // Host MBOX_STATUS of mailbox i against the model. The count must be exact
    // whenever the model holds no send or receive in flight for the mailbox.
    static task automatic mbox_status_check(int mbox, string when, int want = -1);
      logic [31:0] status;
      logic [31:0] expect_status;
      logic [1:0]  resp;
      int          low;
      int          high;
      u_host.read(MBOX_DATA + REG_AW'(8 * mbox + 4), status, resp);
      model_ref.mbox_bounds(mbox, low, high);
      if (low != high) begin
        fail($sformatf("%s: mailbox %0d not settled in the model (%0d to %0d words)", when, mbox,
                       low, high));
        return;
      end
      if (want >= 0 && want != low) begin
        fail($sformatf("%s: model holds %0d words in mailbox %0d, the test expects %0d", when,
                       low, mbox, want));
      end
      expect_status = {24'd0, 4'(low), 2'b00, low == int'(MBOX_WORDS), low == 0};
      if (resp != AXI_OKAY || status != expect_status) begin
        fail($sformatf("%s: MBOX_STATUS %0d reads %h (resp %0d), expected %h", when, mbox, status,
                       resp, expect_status));
      end
    endtask

    // Waits until tile has ended its program
    static task automatic wait_tile_end(int tile, int unsigned limit, string what);
      longint unsigned start;
      start = cycle;
      while (!u_dram.tohost_seen[tile] && cycle - start < limit) repeat (32) @(posedge clk);
      if (!u_dram.tohost_seen[tile]) begin
        fail($sformatf("%s: tile %0d does not end within %0d cycles", what, tile, limit));
      end else if (u_dram.tohost[tile] != 64'd1) begin
        fail($sformatf("%s: tile %0d reports failure code 0x%0h", what, tile,
                       u_dram.tohost[tile] >> 1));
      end
    endtask

    // MBOX_STATUS after host sends and receives, tile sends, a parked send,
    // tile receives and a parked receive, all on mailbox 1 of partition 0
    static task automatic test_sync_mbox_status();
      localparam int MBOX     = 1;
      localparam int SENDER   = 0;
      localparam int RECEIVER = 1;
      logic [63:0] word;
      logic [1:0]  resp;
      logic [31:0] data;
      int          next_host;
      begin_part_test("top_reconfig");
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE);
      mbox_status_check(MBOX, "after reset", 0);

      // Host fills and empties the mailbox
      for (int i = 0; i < MBOX_WORDS; i++) begin
        host_send(MBOX, host_word(MBOX, i) >> 32, 32'(i));
        mbox_status_check(MBOX, $sformatf("host send %0d", i), i + 1);
      end
      host_send(MBOX, host_word(MBOX, MBOX_WORDS) >> 32, 32'(MBOX_WORDS), AXI_SLVERR);
      mbox_status_check(MBOX, "host send to the full mailbox", MBOX_WORDS);
      for (int i = 0; i < MBOX_WORDS; i++) begin
        host_receive(MBOX, word, 100);
        if (word != host_word(MBOX, i)) fail($sformatf("host receives %h, expected word %0d", word, i));
        mbox_status_check(MBOX, $sformatf("host receive %0d", i), MBOX_WORDS - 1 - i);
      end
      u_host.read(MBOX_DATA + REG_AW'(8 * MBOX), data, resp);
      if (resp != AXI_SLVERR) fail($sformatf("host receive from the empty mailbox answered %0d", resp));
      mbox_status_check(MBOX, "host receive from the empty mailbox", 0);

      // Five host words, then six tile sends: the fourth parks on the full
      // mailbox and is not counted
      for (int i = 0; i < 5; i++) host_send(MBOX, host_word(MBOX, i) >> 32, 32'(i));
      mbox_status_check(MBOX, "five host words", 5);
      set_role(SENDER, MODE_SEND, MBOX, 6);
      start_roles(tile_bit(SENDER));
      wait_progress(tile_bit(SENDER), 2, 20000, "tile sends before the full mailbox");
      repeat (2000) @(posedge clk);
      if (progress(SENDER) != 3) fail($sformatf("tile sender at %0d sends, expected 3 and a parked send",
                                                progress(SENDER)));
      mbox_status_check(MBOX, "parked send", MBOX_WORDS);

      // Each host receive releases one parked send
      for (int i = 0; i < 3; i++) begin
        host_receive(MBOX, word, 100);
        if (word != host_word(MBOX, i)) fail($sformatf("host receives %h, expected word %0d", word, i));
      end
      wait_tile_end(SENDER, 20000, "tile sends");
      mbox_status_check(MBOX, "tile sends done", MBOX_WORDS);
      next_host = 3;
      for (int i = 0; i < MBOX_WORDS; i++) begin
        logic [63:0] want;
        want = i < 2 ? host_word(MBOX, next_host + i) : {8'(SENDER), 8'(MBOX), 48'(i - 2)};
        host_receive(MBOX, word, 100);
        if (word != want) fail($sformatf("host receives %h, expected %h", word, want));
        mbox_status_check(MBOX, $sformatf("host receive %0d after the tile sends", i),
                          MBOX_WORDS - 1 - i);
      end

      // Tile receives four of six host words, then parks on the empty mailbox.
      // The receive role keeps its sequence per sender in DRAM across runs.
      for (int i = 0; i < 6; i++) host_send(MBOX, host_word(MBOX, i) >> 32, 32'(i));
      set_role(RECEIVER, MODE_RECEIVE, MBOX, 4);
      start_roles(tile_bit(RECEIVER));
      wait_tile_end(RECEIVER, 20000, "tile receives");
      mbox_status_check(MBOX, "tile receives done", 2);
      set_role(RECEIVER, MODE_RECEIVE, MBOX, 3);
      restart_role(RECEIVER);
      wait_progress(tile_bit(RECEIVER), 1, 20000, "tile receives before the empty mailbox");
      repeat (2000) @(posedge clk);
      if (u_dram.tohost_seen[RECEIVER]) fail("tile receive from the empty mailbox does not park");
      mbox_status_check(MBOX, "parked receive", 0);
      host_send(MBOX, host_word(MBOX, 6) >> 32, 32'(6));
      wait_tile_end(RECEIVER, 20000, "parked receive");
      mbox_status_check(MBOX, "parked receive served", 0);
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask

    // Issue cycle of the next DOORBELL load of tile, 0 after limit cycles
    static task automatic doorbell_load(int tile, int unsigned limit, output longint unsigned issue);
      longint unsigned start;
      issue = 0;
      start = cycle;
      while (issue == 0 && cycle - start < limit) begin
        @(negedge clk);
        foreach (model_ref.port_q[tile][jv_ref_pkg::PORT_LSU][i]) begin
          jv_ref_pkg::jv_ref_txn txn;
          txn = model_ref.port_q[tile][jv_ref_pkg::PORT_LSU][i];
          if (txn.target == jv_ref_pkg::DEST_SYNC && txn.sync_kind == jv_ref_pkg::SYNC_BELL
              && txn.op == OP_READ) begin
            issue = txn.issue_cycle;
          end
        end
      end
    endtask

    // Rings a tile doorbell while the tile's DOORBELL load is watched, so a
    // load issued before the write response is seen as well
    static task automatic ring_tile(logic [REG_AW-1:0] addr, logic [31:0] bits, int tile,
                                    output longint unsigned rang, output longint unsigned issue);
      longint unsigned answered;
      longint unsigned seen;
      fork
        begin
          reg_write(addr, bits);
          answered = model_ref.now_cycle;
        end
        doorbell_load(tile, 20000, seen);
      join
      rang  = answered;
      issue = seen;
    endtask

    // The host rings each tile's doorbell with the external interrupt masked,
    // then enabled, and every tile rings the host. The program checks mip,
    // the trap count and the DOORBELL values, and reports its step and trap
    // count in its control block. The cycles from a ring's write response to
    // the DOORBELL load of a tile polling mip, and to the load of its
    // handler, are printed and not checked. The specified delay of MEIP
    // behind the doorbell is one cycle, but these figures also hold the
    // host write's own timing, the core pipeline and, for the handler, its
    // fetch from DRAM, none of which has a specified figure.
    static task automatic test_sync_doorbell_irq();
      localparam logic [REG_AW-1:0] TILE_BELL  = 16'h4008;
      localparam logic [REG_AW-1:0] HOST_BELL  = 16'h400C;
      localparam int                C_TRAPS    = 4;
      localparam int                RINGS      = 4;
      localparam logic [31:0]       IRQ_MBOX   = 32'h8;
      logic [31:0]     data;
      logic [31:0]     all_tiles;
      longint unsigned rang;
      longint unsigned issue;
      longint unsigned worst;
      longint unsigned first;
      longint unsigned poll_worst;
      all_tiles = 32'((64'd1 << N_TILES) - 1);
      begin_part_test("sync_doorbell_irq");
      reg_write(REG_IRQ_ENABLE, IRQ_MBOX);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_IDLE, 0, RINGS);
      start_roles('1);
      wait_progress('1, 0, 20000, "program start");
      reg_read(TILE_BELL, data);
      if (data != 0) fail($sformatf("TILE_DOORBELL reads %h before any ring", data));

      // Masked: mip.MEIP only, and the ring reaches its own tile alone
      poll_worst = 0;
      for (int t = 0; t < N_TILES; t++) begin
        ring_tile(TILE_BELL, 32'(tile_bit(t)) | ~all_tiles, t, rang, issue);
        if (issue == 0) fail($sformatf("tile %0d does not see its doorbell", t));
        else if (issue > rang && issue - rang > poll_worst) poll_worst = issue - rang;
        wait_progress(tile_bit(t), 1, 20000, "masked doorbell");
        repeat (500) @(posedge clk);
        for (int u = t + 1; u < N_TILES; u++) begin
          if (progress(u) != 1) fail($sformatf("ring of tile %0d moves tile %0d", t, u));
        end
        reg_read(TILE_BELL, data);
        if (data != 0) fail($sformatf("TILE_DOORBELL reads %h after tile %0d cleared it", data, t));
      end

      $display("tb: doorbell to DOORBELL load of a polling tile %0d cycles at most", poll_worst);

      // Enabled: one trap per ring, from the ring's write response to the
      // handler's DOORBELL load
      worst = 0;
      first = 0;
      for (int t = 0; t < N_TILES; t++) begin
        wait_progress(tile_bit(t), 2, 20000, "interrupt enable");
        for (int k = 0; k < RINGS; k++) begin
          ring_tile(TILE_BELL, 32'(tile_bit(t)), t, rang, issue);
          if (issue == 0) begin
            fail($sformatf("tile %0d takes no interrupt for ring %0d", t, k));
            break;
          end
          if (k == 0 && issue > rang) first = issue - rang;
          if (k > 0 && issue > rang && issue - rang > worst) worst = issue - rang;
          while (role_word(t, C_TRAPS) <= 64'(k) && model_ref.now_cycle - issue < 20000) begin
            @(posedge clk);
          end
          for (int u = 0; u < N_TILES; u++) begin
            if (role_word(u, C_TRAPS) != 64'(u < t ? RINGS : (u == t ? k + 1 : 0))) begin
              fail($sformatf("tile %0d counts %0d traps after ring %0d of tile %0d", u,
                             role_word(u, C_TRAPS), k, t));
            end
          end
        end
      end
      $display("tb: doorbell to handler load %0d cycles at most on a first ring, %0d later",
               first, worst);

      // Every tile rings the host
      tile_mask = '1;
      wait_tohost();
      reg_read(HOST_BELL, data);
      if (data != all_tiles) fail($sformatf("HOST_DOORBELL reads %h, expected %h", data, all_tiles));
      reg_read(REG_IRQ_STATUS, data);
      if (data != IRQ_MBOX) fail($sformatf("IRQ_STATUS reads %h after the host rings", data));
      repeat (2) @(posedge clk);
      if (!irq_o) fail("irq_o low with IRQ_STATUS.MBOX set and enabled");
      reg_write(REG_IRQ_ENABLE, 32'h0);
      repeat (2) @(posedge clk);
      if (irq_o) fail("irq_o high with IRQ_ENABLE.MBOX clear");
      reg_write(REG_IRQ_ENABLE, IRQ_MBOX);
      repeat (2) @(posedge clk);
      if (!irq_o) fail("irq_o low after IRQ_ENABLE.MBOX is set again");
      reg_write(REG_IRQ_STATUS, IRQ_MBOX);
      repeat (2) @(posedge clk);
      if (irq_o) fail("irq_o high after IRQ_STATUS.MBOX is cleared");
      reg_read(HOST_BELL, data);
      if (data != all_tiles) fail("clearing IRQ_STATUS.MBOX changes HOST_DOORBELL");
      reg_write(HOST_BELL, 32'(tile_bit(0)));
      reg_read(HOST_BELL, data);
      if (data != (all_tiles & ~32'(tile_bit(0)))) begin
        fail($sformatf("HOST_DOORBELL reads %h after clearing bit 0", data));
      end
      reg_write(HOST_BELL, 32'hFFFF_FFFF);
      reg_read(HOST_BELL, data);
      if (data != 0) fail($sformatf("HOST_DOORBELL reads %h after clearing every bit", data));

      // Tile doorbells hold until their tile clears them, which the ended
      // programs no longer do
      reg_write(TILE_BELL, all_tiles);
      reg_write(TILE_BELL, 32'h0);
      reg_read(TILE_BELL, data);
      if (data != all_tiles) fail($sformatf("TILE_DOORBELL reads %h after ringing every tile", data));
      reg_write(REG_IRQ_ENABLE, 32'h3);
      finish_part_test();
    endtask

    // Array reset while every tile but the last is parked at a barrier of
    // generation 3, the last sends slowly into a mailbox and the host has
    // words in another. The first host access after the reset and every
    // later one see empty mailboxes and doorbells, and a barrier round and
    // a mailbox round then run from generation zero.
    static task automatic test_top_reset_sync_live();
      localparam int                BARRIER   = 2;
      localparam int                MBOX      = 0;
      localparam int                HOST_MBOX = 1;
      localparam int                SENDER    = LAST_TILE;
      localparam int                RECEIVER  = 1;
      localparam logic [REG_AW-1:0] TILE_BELL = 16'h4008;
      localparam logic [REG_AW-1:0] HOST_BELL = 16'h400C;
      logic [N_TILES-1:0] parked;
      logic [31:0]        data;
      logic [1:0]         resp;
      logic [63:0]        word;
      longint unsigned    start;
      int                 low;
      int                 high;
      parked = ~tile_bit(SENDER);
      begin_part_test("top_reconfig");
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_BARRIER, BARRIER, 3, 0, 1);
      start_roles('1);
      tile_mask = '1;
      wait_tohost();

      // Live state: parked arrivals, a partly filled mailbox on each side
      // and a tile doorbell
      for (int t = 0; t < N_TILES; t++) begin
        if (parked[t]) begin
          set_role(t, MODE_BARRIER, BARRIER, 1, 0, 1);
          restart_role(t);
        end
      end
      set_role(SENDER, MODE_SEND, MBOX, 40, 300);
      restart_role(SENDER);
      for (int i = 0; i < 3; i++) host_send(HOST_MBOX, host_word(HOST_MBOX, i) >> 32, 32'(i));
      reg_write(TILE_BELL, 32'(tile_bit(SENDER)));
      start = cycle;
      do begin
        repeat (16) @(posedge clk);
        model_ref.mbox_bounds(MBOX, low, high);
      end while (low < 3 && cycle - start < 100000);
      if (low < 3) fail($sformatf("mailbox %0d holds %0d words before the reset", MBOX, low));
      for (int t = 0; t < N_TILES; t++) begin
        bit waiting;
        waiting = 1'b0;
        foreach (model_ref.port_q[t][jv_ref_pkg::PORT_LSU][i]) begin
          if (model_ref.port_q[t][jv_ref_pkg::PORT_LSU][i].target == jv_ref_pkg::DEST_SYNC
              && model_ref.port_q[t][jv_ref_pkg::PORT_LSU][i].sync_kind == jv_ref_pkg::SYNC_BAR) begin
            waiting = 1'b1;
          end
        end
        if (parked[t] && (!waiting || progress(t) != 0)) begin
          fail($sformatf("tile %0d is not parked at barrier %0d before the reset", t, BARRIER));
        end
      end
      if (progress(SENDER) >= 40) fail("mailbox traffic over before the reset");
      $display("tb: array reset at cycle %0d, mailbox %0d holds %0d words, sender at %0d", cycle,
               MBOX, low, progress(SENDER));

      rst_ni <= 1'b0;
      repeat (4 + $urandom_range(8)) @(posedge clk);
      rst_ni <= 1'b1;

      // First cycle after the reset ends, as in reset_array
      @(posedge clk);
      @(posedge clk);
      u_host.read(MBOX_DATA + REG_AW'(8 * MBOX + 4), data, resp);
      if (!first_arvalid) fail("status read not presented in the first cycle after reset");
      if (resp != AXI_OKAY || data != 32'h1) begin
        fail($sformatf("MBOX_STATUS %0d in the first cycle after reset reads %h (resp %0d)", MBOX,
                       data, resp));
      end
      for (int m = 0; m < 4 * int'(N_PARTS); m++) mbox_status_check(m, "after reset", 0);
      u_host.read(MBOX_DATA + REG_AW'(8 * HOST_MBOX), data, resp);
      if (resp != AXI_SLVERR) fail($sformatf("host receive after reset answered %0d", resp));
      reg_read(TILE_BELL, data);
      if (data != 0) fail($sformatf("TILE_DOORBELL reads %h after reset", data));
      reg_read(HOST_BELL, data);
      if (data != 0) fail($sformatf("HOST_DOORBELL reads %h after reset", data));
      reg_read(MBOX_RX_HI, data);
      if (data != 0) fail($sformatf("MBOX_RX_HI reads %h after reset", data));
      reg_read(MBOX_TX_HI, data);
      if (data != 0) fail($sformatf("MBOX_TX_HI reads %h after reset", data));

      // Barrier round from generation zero with every tile
      begin_part_test("top_reconfig");
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, MODE_BARRIER, BARRIER, BARRIER_ROUNDS, $urandom_range(40), 1);
      end
      start_roles('1);
      tile_mask = '1;
      wait_tohost();
      for (int t = 0; t < N_TILES; t++) begin
        if (role_word(t, R_RESULT) != BARRIER_ROUNDS) begin
          fail($sformatf("tile %0d last generation %0d after reset, expected %0d", t,
                         role_word(t, R_RESULT), BARRIER_ROUNDS));
        end
      end

      // Mailbox round between two tiles and with the host
      set_role(0, MODE_SEND, MBOX, 2 * MBOX_WORDS);
      set_role(RECEIVER, MODE_RECEIVE, MBOX, 2 * MBOX_WORDS, 20);
      restart_role(0);
      restart_role(RECEIVER);
      for (int i = 0; i < 3; i++) host_send(HOST_MBOX, host_word(HOST_MBOX, i) >> 32, 32'(i));
      for (int i = 0; i < 3; i++) begin
        host_receive(HOST_MBOX, word, 100);
        if (word != host_word(HOST_MBOX, i)) begin
          fail($sformatf("host receives %h after reset, expected word %0d", word, i));
        end
      end
      wait_tile_end(0, 50000, "mailbox round");
      wait_tile_end(RECEIVER, 50000, "mailbox round");
      mbox_status_check(MBOX, "after the mailbox round", 0);
      model_ref.mbox_expect_empty();
      finish_part_test();
    endtask
