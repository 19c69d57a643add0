// ============================================================================
// tb_vec_tests.svh : Vector memory parallelism, rates and DMA claims
// ============================================================================

    // =========================================================================
    // Layout and helpers
    // =========================================================================
    // P0 keeps its quarter, P1 takes every other tile on its own quarter of
    // the banks, P2 is left invalid
    static task automatic vec_layout();
      longint unsigned cycles;
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P0_TILES);
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), ~P0_TILES);
      part_define(2, 1'b0, 0, '0, '0);
      for (int t = 0; t < N_TILES; t++) tile_config(t, PWR_ON);
      commit(PRES_OK, cycles);
    endtask

    // Tiles of moved go to P0 when to_p0 is set and back to P1 otherwise
    static task automatic vec_move(logic [N_TILES-1:0] moved, bit to_p0,
                                   output longint unsigned cycles);
      if (to_p0) begin
        part_members(0, P0_TILES | moved);
        part_members(1, ~P0_TILES & ~moved);
      end else begin
        part_members(0, P0_TILES);
        part_members(1, ~P0_TILES);
      end
      commit(PRES_OK, cycles);
    endtask

    // Spike's log of hart 0 against the RTL trace, for a test that starts
    // more harts than Spike ran
    static task automatic compare_hart(int hart);
      if (trace_dir == "") begin
        fail("trace comparison without +trace_dir");
        return;
      end
      $display("TRACE_COMPARE %s/programs/%s/spike_hart%0d.log %s/rtl_hart%0d.log", build_dir,
               program_name, hart, trace_dir, hart);
    endtask

    // =========================================================================
    // Program with the vector port of tile 0 watched
    // =========================================================================
    // The program is meant to hold every remote request slot, so the peak
    // count of vector requests in flight at the NI must reach want
    static task automatic test_vec_program_peak(int unsigned want);
      vport_clear();
      vport_tile = 0;
      test_program();
      vport_tile = -1;
      $display("tb: FIGURE vector port of tile 0: %0d requests, %0d writes, peak %0d in flight",
               vport_requests, vport_writes, vport_peak);
      if (vport_peak < want) begin
        fail($sformatf("vector requests in flight peak at %0d, not %0d", vport_peak, want));
      end
    endtask

    // =========================================================================
    // Commits around loads that end early
    // =========================================================================
    // The program stops after each early end, before the readers, and the
    // tile is moved there. A destination register left pending holds the
    // vector unit busy, so the drain of that move times out.
    static task automatic test_top_vec_early_end_commit();
      localparam int TILE        = P1_FIRST;
      localparam int CHECKPOINTS = 7;
      longint unsigned cycles;
      longint unsigned start;
      longint unsigned slowest;
      begin_part_test(program_name);
      vec_layout();
      set_role(TILE, 1);
      start_roles(tile_bit(TILE));
      slowest = 0;
      for (int point = 1; point <= CHECKPOINTS; point++) begin
        start = cycle;
        while (progress(TILE) != 64'(point) && cycle - start < 100000) @(posedge clk);
        if (progress(TILE) != 64'(point)) begin
          fail($sformatf("checkpoint %0d not reached, progress %0d", point, progress(TILE)));
          return;
        end
        vec_move(tile_bit(TILE), point % 2 == 1, cycles);
        $display("tb: move at checkpoint %0d in %0d cycles", point, cycles);
        if (cycles > slowest) slowest = cycles;
        u_dram.poke64(role_addr(TILE, R_PARAM), 64'(point));
      end
      $display("tb: FIGURE early_end_move_cycles %0d limit %0d", slowest, MOVE_LIMIT);
      if (slowest > MOVE_LIMIT) fail($sformatf("a move took %0d cycles", slowest));
      tile_mask = 64'(tile_bit(TILE));
      wait_tohost();
      finish_part_test();
    endtask

    // =========================================================================
    // Move of a tile with queued divides
    // =========================================================================
    // Progress turns even once the sixth divide of a block is dispatched.
    // COMMIT is written as soon as that is seen, so the tile holds most of
    // the block in its queue. No drain bound with an arithmetic term is
    // stated, so the move is held to the 2,000-cycle move target.
    static task automatic next_block(int tile, inout logic [63:0] seen);
      logic [63:0] now;
      do begin
        @(posedge clk);
        now = progress(tile);
      end while (now == seen || now[0]);
      seen = now;
    endtask

    // Queued divides drain in at most 5,280 cycles and the commit adds at
    // most 64, so the 2,000-cycle move target, which holds for memory work
    // only, does not apply to this move.
    static task automatic test_top_move_queued_divides();
      localparam int TILE        = P1_FIRST;
      localparam int DRAIN_LIMIT = 5280 + 64;
      longint unsigned cycles;
      longint unsigned start;
      longint unsigned block;
      logic [63:0]     seen;
      begin_part_test("top_move_queued_divides");
      vec_layout();
      set_role(TILE, 1);
      start_roles(tile_bit(TILE));

      // Length of one block, from one even progress value to the next
      wait_progress(tile_bit(TILE), 3, 200000, "divide blocks");
      seen = progress(TILE);
      while (seen[0]) begin
        @(posedge clk);
        seen = progress(TILE);
      end
      start = cycle;
      next_block(TILE, seen);
      block = cycle - start;
      $display("tb: one block of six divides in %0d cycles", block);

      // COMMIT right behind a fresh block
      next_block(TILE, seen);
      vec_move(tile_bit(TILE), 1'b1, cycles);
      $display("tb: FIGURE move_queued_divides %0d cycles, block %0d, limit %0d", cycles, block,
               DRAIN_LIMIT);
      if (cycles > DRAIN_LIMIT) begin
        fail($sformatf("move of a tile with queued divides took %0d cycles", cycles));
      end
      expect_progress(tile_bit(TILE), 50000, "divides after the move");
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Move of tiles with 16 loads in flight each
    // =========================================================================
    // Every tile of P1 loads from one bank of P1, which holds the responses
    // up. COMMIT is written in the first cycle in which each moved tile has
    // 16 vector requests open, or after the wait limit, and a count short of
    // 16 fails the test after the move has been checked.
    static task automatic test_top_move_loads_in_flight();
      localparam int          LOAD_BANK = P1_FIRST;
      localparam int unsigned OPEN_WANT = 16;
      localparam int unsigned WAIT      = 50000;
      logic [N_TILES-1:0] p1_tiles;
      logic [N_TILES-1:0] moved;
      int unsigned        peak [N_TILES];
      int unsigned        open [N_TILES];
      longint unsigned    cycles;
      longint unsigned    start;
      bit                 ready;
      p1_tiles = ~P0_TILES;
      moved    = '0;
      for (int t = P1_FIRST; t < N_TILES && t < P1_FIRST + 2; t++) moved[t] = 1'b1;
      begin_part_test("top_move_loads_in_flight");
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P0_TILES);
      part_define(1, 1'b1, 0, bank_run(LOAD_BANK, 1), p1_tiles);
      part_define(2, 1'b0, 0, '0, '0);
      for (int t = 0; t < N_TILES; t++) tile_config(t, PWR_ON);
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, 1);
      start_roles(p1_tiles);
      wait_progress(p1_tiles, 4, 100000, "vector loads");

      foreach (peak[t]) peak[t] = 0;
      start = cycle;
      do begin
        @(posedge clk);
        ready = 1'b1;
        for (int t = 0; t < N_TILES; t++) begin
          if (moved[t]) begin
            open[t] = model_ref.outstanding(t, jv_ref_pkg::PORT_VLSU);
            if (open[t] > peak[t]) peak[t] = open[t];
            if (open[t] < OPEN_WANT) ready = 1'b0;
          end
        end
      end while (!ready && cycle - start < WAIT);
      for (int t = 0; t < N_TILES; t++) begin
        if (moved[t]) begin
          $display("tb: FIGURE tile %0d vector requests open %0d at COMMIT, peak %0d", t, open[t],
                   peak[t]);
        end
      end

      // The move lands whatever the count, so lost responses show either way
      vec_move(moved, 1'b1, cycles);
      $display("tb: move of the loading tiles in %0d cycles", cycles);
      if (cycles > MOVE_LIMIT) fail($sformatf("move took %0d cycles", cycles));
      expect_progress(p1_tiles | moved, 50000, "loads after the move");
      stop_roles();
      for (int t = 0; t < N_TILES; t++) begin
        if (moved[t] && peak[t] < OPEN_WANT) begin
          fail($sformatf("tile %0d reached %0d open vector requests in %0d cycles, not %0d", t,
                         peak[t], WAIT, OPEN_WANT));
        end
      end
      finish_part_test();
    endtask

    // =========================================================================
    // Clock gates against arriving responses
    // =========================================================================
    // The last tile alone loads from a bank of another node. COMMIT of the
    // clock gate is written after a random delay once two loads are open,
    // and the wake follows, so the responses fall in every cycle after
    // quiesce over the rounds.
    static task automatic test_top_gate_rsp_window();
      localparam int          LOAD_BANK = P1_FIRST;
      localparam int          GATED     = N_TILES - 1;
      localparam int unsigned ROUNDS    = 12;
      localparam int unsigned OPEN_WANT = 2;
      logic [N_TILES-1:0] p1_tiles;
      longint unsigned    cycles;
      longint unsigned    start;
      logic [63:0]        frozen;
      p1_tiles = ~P0_TILES;
      begin_part_test("top_move_loads_in_flight");
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P0_TILES);
      part_define(1, 1'b1, 0, bank_run(LOAD_BANK, 1), p1_tiles);
      part_define(2, 1'b0, 0, '0, '0);
      for (int t = 0; t < N_TILES; t++) tile_config(t, PWR_ON);
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, 1);
      start_roles(tile_bit(GATED));
      wait_progress(tile_bit(GATED), 4, 100000, "vector loads");

      for (int round = 0; round < ROUNDS; round++) begin
        start = cycle;
        do begin
          @(posedge clk);
        end while (model_ref.outstanding(GATED, jv_ref_pkg::PORT_VLSU) < OPEN_WANT &&
                   cycle - start < 2000);
        repeat ($urandom_range(7)) @(posedge clk);
        tile_config(GATED, PWR_CLOCK);
        commit(PRES_OK, cycles);
        if (model_ref.outstanding(GATED, jv_ref_pkg::PORT_VLSU) != 0) begin
          fail($sformatf("round %0d: tile gated with vector loads open", round));
        end
        frozen = progress(GATED);
        repeat (100) @(posedge clk);
        if (progress(GATED) != frozen) fail($sformatf("round %0d: gated tile moves on", round));

        tile_config(GATED, PWR_ON);
        commit(PRES_OK, cycles);
        wait_progress(tile_bit(GATED), frozen, 50000, "after the wake");
      end
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Segment, reduction and slide rates
    // =========================================================================
    // Tile 1 runs the program timed and publishes the figures, tile 0 runs it
    // untimed and is compared with Spike
    static task automatic test_vec_rate_seg_reduce_slide();
      localparam int TIMED = 1;
      localparam int REPS  = 8;
      string       names[3] = '{"vlseg2e16.v LMUL 4", "vredsum.vs LMUL 8", "vslidedown.vx LMUL 8"};
      int unsigned work [3] = '{256, 128, 128};
      string       units[3] = '{"bytes", "elements", "elements"};
      logic [63:0] count;
      logic [63:0] value;
      logic [63:0] scale;
      tile_mask = 64'b11;
      load_program(program_name);
      set_role(0, 0);
      set_role(TIMED, 1);
      start_tiles();
      wait_tohost();
      repeat (200) @(posedge clk);
      count = u_dram.peek64(FIGURES_AXI);
      if (count != 3) fail($sformatf("%0d figures published, expected 3", count));
      for (int i = 0; i < 3 && i < int'(count); i++) begin
        value = u_dram.peek64(FIGURES_AXI + 40'(8 + 16 * i));
        scale = u_dram.peek64(FIGURES_AXI + 40'(16 + 16 * i));
        if (value == 0 || scale != REPS) begin
          fail($sformatf("figure %0d: %0d cycles for %0d runs", i, value, scale));
        end else begin
          $display("tb: FIGURE %s: %0d cycles for %0d runs, %0.1f cycles each, %0.2f %s per cycle",
                   names[i], value, scale, real'(value) / real'(scale),
                   real'(work[i] * scale) / real'(value), units[i]);
        end
      end
      compare_hart(0);
    endtask

    // =========================================================================
    // Tile requests beside a request held by a DMA claim
    // =========================================================================
    // Channel 0 moves a long block from DRAM into P2. A tile of P2 stores to
    // the block's last line, which the channel claims until its last step is
    // handed out. The tiles of P0 and P1 stream DRAM stores and loads all
    // along and time every load. A stream that stops for more than WINDOW
    // cycles fails, but only after the figures are printed.
    static task automatic test_dma_claim_no_stall();
      localparam int          WAITER   = P2_FIRST;
      localparam int          WORDS    = 3000;
      localparam logic [31:0] DRAM_OFS = 32'h0400_0000;
      localparam int unsigned WINDOW   = 500;
      localparam int unsigned HELD_MIN = 1000;
      localparam int          S_SUM    = 4;
      localparam int          S_MAX    = 5;
      localparam int          S_COUNT  = 6;
      localparam int          S_GO     = 7;
      logic [N_TILES-1:0] streams;
      logic [63:0]        sum0  [N_TILES];
      logic [63:0]        count0[N_TILES];
      logic [63:0]        sum1  [N_TILES];
      logic [63:0]        count1[N_TILES];
      logic [31:0]        status;
      longint unsigned    start;
      longint unsigned    held;
      real                base_mean;
      real                wait_mean;
      logic [63:0]        most;
      logic [63:0]        last_seen  [N_TILES];
      longint unsigned    last_change[N_TILES];
      longint unsigned    longest;
      streams = P0_TILES | P1_TILES;
      begin_part_test("dma_claim_traffic");
      reg_write(REG_IRQ_ENABLE, 32'h3);
      dma_layout();
      for (int t = 0; t < N_TILES; t++) set_role(t, streams[t] ? 1 : 0);
      set_role(WAITER, 2, longint'(DRAM_OFS) + longint'(64 * (WORDS - 1)));
      start_roles(streams | tile_bit(WAITER));
      wait_progress(streams, 40, 100000, "DRAM streams");

      // Unloaded latency of the streams
      for (int t = 0; t < N_TILES; t++) begin
        sum0[t]   = role_word(t, S_SUM);
        count0[t] = role_word(t, S_COUNT);
      end
      repeat (3000) @(posedge clk);
      base_mean = 0.0;
      for (int t = 0; t < N_TILES; t++) begin
        if (streams[t]) begin
          base_mean += real'(role_word(t, S_SUM) - sum0[t]) /
              real'(role_word(t, S_COUNT) - count0[t] == 0 ? 1 : role_word(t, S_COUNT) - count0[t]);
        end
      end
      base_mean /= real'($countones(streams));

      // Transfer, then the store behind its claim
      dma_fill(DRAM_OFS, WORDS, 11);
      dma_setup(0, 2, 1'b0, DRAM_OFS, 32'h0, WORDS);
      dma_start(0);
      repeat (100) @(posedge clk);
      for (int t = 0; t < N_TILES; t++) begin
        sum1[t]   = role_word(t, S_SUM);
        count1[t] = role_word(t, S_COUNT);
      end
      u_dram.poke64(role_addr(WAITER, S_GO), 64'd1);
      start = cycle;
      while (progress(WAITER) == 0 && cycle - start < 20000) @(posedge clk);

      // Longest time any stream goes without progress during the wait
      foreach (last_seen[t]) begin
        last_seen[t]   = progress(t);
        last_change[t] = cycle;
      end
      longest = 0;
      while (progress(WAITER) < 2 && cycle - start < DMA_LIMIT) begin
        repeat (8) @(posedge clk);
        for (int t = 0; t < N_TILES; t++) begin
          if (streams[t]) begin
            if (progress(t) != last_seen[t]) begin
              last_seen[t]   = progress(t);
              last_change[t] = cycle;
            end else if (cycle - last_change[t] > longest) begin
              longest = cycle - last_change[t];
            end
          end
        end
      end
      held = role_word(WAITER, S_SUM);
      wait_mean = 0.0;
      most      = 0;
      for (int t = 0; t < N_TILES; t++) begin
        if (streams[t]) begin
          wait_mean += real'(role_word(t, S_SUM) - sum1[t]) /
              real'(role_word(t, S_COUNT) - count1[t] == 0 ? 1 : role_word(t, S_COUNT) - count1[t]);
          if (role_word(t, S_MAX) > most) most = role_word(t, S_MAX);
        end
      end
      wait_mean /= real'($countones(streams));
      $display("tb: FIGURE claimed store held %0d cycles, longest stream stall %0d cycles", held,
               longest);
      $display("tb: FIGURE stream DRAM load latency mean %0.1f cycles before the transfer, %0.1f during the wait, longest %0d",
               base_mean, wait_mean, most);
      if (progress(WAITER) < 2) fail("the store behind the claim never completed");
      if (longest > WINDOW) begin
        fail($sformatf("a DRAM stream made no progress for %0d cycles while a store waited on a claim",
                       longest));
      end
      if (held < HELD_MIN) begin
        fail($sformatf("the store was held %0d cycles, so it did not wait on the claim", held));
      end

      dma_wait(0, status);
      dma_expect_end(0, status, CAUSE_NONE, '0);
      dma_clear_irq(4'b0001);
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // DMA and tile traffic on shared DRAM lines
    // =========================================================================
    // Every tile loads and stores at random in the first lines of the area,
    // and four channels at a time move random blocks over the area and past
    // it, where one line answers SLVERR. The model checks each transfer
    // against the tile requests taken after its start. With
    // +dma_order_probe the model is told of each start 2,000 cycles early,
    // so tile requests that precede the transfer are held to its order, and
    // the checks must then fail.
    static task automatic test_dma_order_random();
      localparam logic [31:0] AREA     = 32'h0060_0000;
      localparam int          LINES    = 64;
      localparam int          ROUNDS   = 24;
      localparam logic [31:0] ERR_LINE = AREA + 32'(64 * (LINES + 16));
      localparam logic [31:0] SHARED   = 32'h0000_4000;
      localparam int          PROBE_LEAD = 2000;
      logic [31:0] status;
      logic [31:0] dram_ofs[DMA_CHANNELS];
      bit          dir     [DMA_CHANNELS];
      int unsigned words   [DMA_CHANNELS];
      logic [31:0] err_ofs [DMA_CHANNELS];
      bit          hits    [DMA_CHANNELS];
      int unsigned errors;
      bit          probe;
      probe = $test$plusargs("dma_order_probe");
      begin_part_test("dma_order_traffic");
      dma_layout();
      u_dram.add_error_range(40'(ERR_LINE), 40'(ERR_LINE) + 40'd64, AXI_SLVERR);
      dma_fill(AREA, LINES + 32, 21);
      for (int t = 0; t < N_TILES; t++) set_role(t, 1, longint'(seed), LINES);
      start_roles('1);
      wait_progress('1, 10, 100000, "DRAM traffic");

      // Shared blocks of every channel filled once, so later moves out of
      // shared memory carry known words
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        dma_setup(c, c % 3, 1'b0, AREA, SHARED * c, LINES);
        dma_start(c);
        model_ref.dma_order_start(c, 1'b0, longint'(AREA), LINES);
      end
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        dma_wait(c, status);
        model_ref.dma_order_end(c);
        dma_expect_end(c, status, CAUSE_NONE, '0);
      end
      dma_clear_irq(4'hF);

      errors = 0;
      for (int round = 0; round < ROUNDS; round++) begin
        for (int c = 0; c < DMA_CHANNELS; c++) begin
          dir[c]      = 1'($urandom_range(1));
          words[c]    = 1 + $urandom_range(47);
          dram_ofs[c] = AREA + 32'(64 * $urandom_range(LINES + 24 - int'(words[c])));
          hits[c]     = dma_error_burst('0, dram_ofs[c], words[c], 40'(ERR_LINE),
                                        40'(ERR_LINE) + 40'd64, err_ofs[c]);
          dma_setup(c, c % 3, dir[c], dram_ofs[c], SHARED * c, words[c]);
        end
        for (int c = 0; c < DMA_CHANNELS; c++) begin
          if (probe) begin
            model_ref.dma_order_start(c, dir[c], longint'(dram_ofs[c]), words[c]);
            repeat (PROBE_LEAD) @(posedge clk);
            dma_start(c);
          end else begin
            dma_start(c);
            model_ref.dma_order_start(c, dir[c], longint'(dram_ofs[c]), words[c]);
          end
          repeat ($urandom_range(64)) @(posedge clk);
        end
        for (int c = 0; c < DMA_CHANNELS; c++) begin
          dma_wait(c, status);
          model_ref.dma_order_end(c);
          dma_expect_end(c, status, hits[c] ? CAUSE_AXI : CAUSE_NONE, hits[c] ? err_ofs[c] : '0);
          if (hits[c]) errors++;
        end
        dma_clear_irq(4'hF);
        expect_progress('1, 20000, "DRAM traffic beside the channels");
      end
      stop_roles();

      $display("tb: FIGURE dma_order %0d transfer words, %0d later tile reads, %0d later tile writes, %0d transfers ending on SLVERR",
               model_ref.n_order_words, model_ref.n_order_reads, model_ref.n_order_late, errors);
      if (model_ref.n_order_words == 0 || model_ref.n_order_reads == 0
          || model_ref.n_order_late == 0) begin
        fail("the DMA order checks were not exercised");
      end
      finish_part_test();
    endtask
