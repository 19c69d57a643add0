// ============================================================================
// tb_target_tests.svh : Vector store corner case and the move target
// ============================================================================

    // =========================================================================
    // Vector corner case and the move target
    // =========================================================================
    // A move lands while the first tile of P1 has at least 16 indexed-store
    // writes in flight. A tile alone on its own bank peaks at 8 writes in
    // flight, so P1 takes one far bank and its other tiles stream loads from
    // it, which holds up the acknowledges of the stores.
    static task automatic test_top_move_vec_store();
      localparam int VECTOR_TILE = P1_FIRST;
      localparam int SHARED_BANK = P2_FIRST;
      localparam int MODE_STORE  = 0;
      localparam int MODE_LOAD   = 1;
      localparam int MOVE_ATTEMPTS = 16;
      logic [N_TILES-1:0] p1_tiles;
      longint unsigned    cycles;
      longint unsigned    start;
      logic [31:0]        status;
      p1_tiles = ~P0_TILES;
      begin_part_test("top_move_vec_store");
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P0_TILES);
      part_define(1, 1'b1, 0, bank_run(SHARED_BANK, 1), p1_tiles);
      part_define(2, 1'b0, 0, '0, '0);
      for (int t = 0; t < N_TILES; t++) tile_config(t, PWR_ON);
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, t == VECTOR_TILE ? MODE_STORE : MODE_LOAD);
      start_roles(p1_tiles);
      wait_progress(p1_tiles, 4, 100000, "vector stores and loads");

      // Port-level view of the stores before the move
      vport_clear();
      vport_tile = VECTOR_TILE;
      repeat (5000) @(posedge clk);
      $display("tb: vector port of tile %0d in 5000 cycles: %0d requests, %0d of them writes",
               VECTOR_TILE, vport_requests, vport_writes);
      $display("tb: %0d responses, %0d cycles refused, %0d cycles busy, peak %0d in flight",
               vport_responses, vport_refused, vport_active, vport_peak);
      $display("tb: mean latency %0.1f cycles",
               real'(vport_latency_sum) / real'(vport_responses == 0 ? 1 : vport_responses));

      // COMMIT written as soon as 16 writes are open. The unit holds at most
      // 16, so the count can drop to 15 before the write is accepted; the
      // tile then moves back and the move is tried again, up to 16 times,
      // because a cycle more on the way to the unit makes a miss likelier.
      for (int attempt = 1; attempt <= MOVE_ATTEMPTS; attempt++) begin
        part_members(0, P0_TILES | tile_bit(VECTOR_TILE));
        part_members(1, p1_tiles & ~tile_bit(VECTOR_TILE));
        reg_write(REG_IRQ_STATUS, 32'h3);
        commit_open = -1;
        vport_tile  = VECTOR_TILE;
        start       = cycle;
        while (model_ref.outstanding(VECTOR_TILE, jv_ref_pkg::PORT_VLSU) < 16
               && cycle - start < 100000) begin
          @(posedge clk);
        end
        reg_write(REG_COMMIT, 32'h1);
        vport_tile = -1;
        $display("tb: COMMIT written with %0d vector writes of tile %0d in flight", commit_open,
                 VECTOR_TILE);
        start = cycle;
        while (!irq_o && cycle - start < COMMIT_LIMIT) @(posedge clk);
        repeat (4) @(posedge clk);
        read_status(status);
        if (status[0] || status[6:4] != 3'(PRES_OK)) begin
          fail($sformatf("PART_STATUS %h after the move", status));
        end
        if (commit_open >= 16 || attempt == MOVE_ATTEMPTS) break;
        part_members(0, P0_TILES);
        part_members(1, p1_tiles);
        commit(PRES_OK, cycles);
        expect_progress(p1_tiles, 50000, "vector stores after the move back");
      end
      if (commit_open < 16) fail($sformatf("COMMIT written with %0d vector writes in flight",
                                           commit_open));
      reg_write(REG_IRQ_STATUS, 32'h3);
      expect_progress(p1_tiles, 50000, "vector stores after the move");
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Move target
    // =========================================================================
    typedef enum int {
      MOVE_SCALAR,
      MOVE_VECTOR,
      MOVE_BANKS
    } move_case_e;

    typedef struct {
      longint unsigned move_cycles;
      longint unsigned begin_at;
      longint unsigned commit_at;
      longint unsigned done_at;
      longint unsigned blocks;
      longint unsigned latency[2];
      longint unsigned replies[2];
      int unsigned     open[N_TILES];
    } perf_result_t;

    static longint unsigned perf_base[N_TILES][$];
    static longint unsigned perf_moved[N_TILES][$];

    // One window of P2's FIR stream, with or without the move. Both runs
    // start from reset with the random generator reseeded, so the DRAM model
    // answers alike and the two runs match cycle for cycle until the move.
    static task automatic perf_run(move_case_e kind, bit with_move, output perf_result_t result);
      logic [N_TILES-1:0] started;
      logic [63:0]        earlier[N_TILES];
      longint unsigned    origin;
      longint unsigned    start;
      tb_wait_pkg::active = 1'b1;
      repeat (64) @(posedge clk);
      void'($urandom(seed));
      begin_part_test("top_perf_move");
      layout_three();

      // Roles
      started = ~P0_TILES;
      if (kind == MOVE_BANKS) started = '1;
      for (int t = 0; t < N_TILES; t++) begin
        logic [63:0] mode;
        mode = 64'd0;
        if (t >= P2_FIRST) mode = PERF_FIR;
        else if (t >= P1_FIRST) mode = kind == MOVE_SCALAR ? PERF_FREE : PERF_VECTOR;
        else if (kind == MOVE_BANKS) mode = PERF_FREE;
        set_role(t, int'(mode));
        tb_wait_pkg::tile_part[t] = t >= P2_FIRST ? 2 : (t >= P1_FIRST ? 1 : 0);
      end
      start_roles(started);

      // Window from the end of the second FIR block of the first P2 tile
      start = cycle;
      while (progress(P2_FIRST) < 2 && cycle - start < 200000) @(posedge clk);
      if (progress(P2_FIRST) < 2) fail("FIR start: no second block within 200000 cycles");
      for (int t = 0; t < N_TILES; t++) begin
        earlier[t] = progress(t);
        perf_stamps[t].delete();
        for (int port = 0; port < 2; port++) begin
          perf_latency[port][t] = 0;
          perf_replies[port][t] = 0;
        end
      end
      origin                      = cycle;
      perf_commit_at              = 0;
      perf_irq_at                 = 0;
      perf_record                 = 1'b1;
      tb_wait_pkg::run            = int'(with_move);
      tb_wait_pkg::start_time     = $time;
      tb_wait_pkg::enable         = 1'b1;
      result.move_cycles          = 0;
      result.begin_at             = PERF_WINDOW;
      fork
        repeat (PERF_WINDOW) @(posedge clk);
        if (with_move) begin
          repeat (PERF_WINDOW / 4) @(posedge clk);
          result.begin_at = cycle - origin;
          if (kind == MOVE_BANKS) begin
            part_define(0, 1'b1, QUARTER_LOG2 + 1, bank_run(0, 2 * QUARTER),
                        tile_run(0, 2 * QUARTER));
            part_define(1, 1'b0, 0, '0, '0);
          end else begin
            part_members(0, tile_run(0, 2 * QUARTER));
            part_members(1, '0);
          end

          // With vector traffic, COMMIT follows a cycle in which every
          // moving tile holds at least four vector requests
          if (kind != MOVE_SCALAR) begin
            start = cycle;
            while (!perf_all_open(4) && cycle - start < MOVE_LIMIT) @(posedge clk);
          end
          commit(PRES_OK, result.move_cycles);
          for (int t = P1_FIRST; t < P2_FIRST; t++) tb_wait_pkg::tile_part[t] = 0;
        end
      join
      tb_wait_pkg::enable = 1'b0;
      perf_record         = 1'b0;

      // Results relative to the window
      result.commit_at = perf_commit_at > origin ? perf_commit_at - origin : 0;
      result.done_at   = perf_irq_at > perf_commit_at ? perf_irq_at - origin : 0;
      result.open      = perf_open;
      result.blocks    = 0;
      result.latency   = '{0, 0};
      result.replies   = '{0, 0};
      for (int t = P2_FIRST; t < N_TILES; t++) begin
        result.blocks += progress(t) - earlier[t];
        for (int port = 0; port < 2; port++) begin
          result.latency[port] += perf_latency[port][t];
          result.replies[port] += perf_replies[port][t];
        end
      end
      for (int t = 0; t < N_TILES; t++) begin
        if (with_move) perf_moved[t].delete();
        else perf_base[t].delete();
        foreach (perf_stamps[t][i]) begin
          if (with_move) perf_moved[t].push_back(perf_stamps[t][i] - origin);
          else perf_base[t].push_back(perf_stamps[t][i] - origin);
        end
      end
      stop_roles();
      tb_wait_pkg::active = 1'b0;
    endtask

    static function automatic bit perf_all_open(int unsigned least);
      for (int t = P1_FIRST; t < P2_FIRST; t++) begin
        if (model_ref.outstanding(t, jv_ref_pkg::PORT_VLSU) < least) return 1'b0;
      end
      return 1'b1;
    endfunction

    static function automatic string mean(longint unsigned sum, longint unsigned count);
      return count == 0 ? "n/a" : $sformatf("%0.2f", real'(sum) / real'(count));
    endfunction

    // Completions of P2 in [first, last) of the window
    static function automatic longint unsigned perf_count(bit moved, longint unsigned first,
                                                          longint unsigned last);
      longint unsigned sum;
      sum = 0;
      for (int t = P2_FIRST; t < N_TILES; t++) begin
        if (moved) begin
          foreach (perf_moved[t][i]) begin
            if (perf_moved[t][i] >= first && perf_moved[t][i] < last) sum++;
          end
        end else begin
          foreach (perf_base[t][i]) begin
            if (perf_base[t][i] >= first && perf_base[t][i] < last) sum++;
          end
        end
      end
      return sum;
    endfunction

    static function automatic string percent(longint base, longint moved);
      if (base == 0) return "n/a";
      return $sformatf("%0.3f%%", 100.0 * real'(base - moved) / real'(base));
    endfunction

    static function automatic longint unsigned other_waits(int which, int first, int last);
      return tb_wait_pkg::span(which, first, last, tb_wait_pkg::WAIT_OTHER_LINK)
           + tb_wait_pkg::span(which, first, last, tb_wait_pkg::WAIT_OTHER_HOLD)
           + tb_wait_pkg::span(which, first, last, tb_wait_pkg::WAIT_OTHER_CREDIT);
    endfunction

    // Change of all P2 waits at one site between the runs
    static function automatic longint perf_site_change(int site);
      longint change;
      change = 0;
      for (int cause = 0; cause < tb_wait_pkg::N_CAUSES; cause++) begin
        change += longint'(tb_wait_pkg::per_site[1][site][cause])
                - longint'(tb_wait_pkg::per_site[0][site][cause]);
      end
      return change < 0 ? -change : change;
    endfunction

    // Waits of P2 flits by phase of the move run, both runs over the same cycles
    static task automatic perf_waits(perf_result_t moved);
      int    bounds[4];
      string phase[3];
      bounds = '{0, int'(moved.begin_at), int'(moved.done_at) + 1, PERF_WINDOW};
      phase  = '{"before the move", "host writes to done", "after the move"};
      for (int p = 0; p < 3; p++) begin
        for (int which = 0; which < 2; which++) begin
          $display("tb: waits %-20s %-12s other %6d  sequence %4d  no-cause %6d  own %7d",
                   phase[p], which == 0 ? "without move" : "with move",
                   other_waits(which, bounds[p], bounds[p+1]),
                   tb_wait_pkg::span(which, bounds[p], bounds[p+1], tb_wait_pkg::WAIT_SEQUENCE),
                   tb_wait_pkg::span(which, bounds[p], bounds[p+1], tb_wait_pkg::WAIT_FREE),
                   tb_wait_pkg::span(which, bounds[p], bounds[p+1], tb_wait_pkg::WAIT_OWN));
        end
      end
      $display("tb: FIGURE p2_waits_behind_other %0d without the move, %0d with it",
               other_waits(0, 0, PERF_WINDOW), other_waits(1, 0, PERF_WINDOW));
      $display("tb: FIGURE p2_waits_behind_sequence %0d",
               tb_wait_pkg::span(1, 0, PERF_WINDOW, tb_wait_pkg::WAIT_SEQUENCE));
      $display("tb: no-cause waits from the host writes to done %0d without the move, %0d with it",
               tb_wait_pkg::span(0, bounds[1], bounds[2], tb_wait_pkg::WAIT_FREE),
               tb_wait_pkg::span(1, bounds[1], bounds[2], tb_wait_pkg::WAIT_FREE));

      // Sites where P2 waited more behind other traffic with the move
      for (int site = 0; site < tb_wait_pkg::N_SITES; site++) begin
        longint unsigned base_other;
        longint unsigned move_other;
        base_other = tb_wait_pkg::per_site[0][site][tb_wait_pkg::WAIT_OTHER_LINK]
                   + tb_wait_pkg::per_site[0][site][tb_wait_pkg::WAIT_OTHER_HOLD]
                   + tb_wait_pkg::per_site[0][site][tb_wait_pkg::WAIT_OTHER_CREDIT];
        move_other = tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_OTHER_LINK]
                   + tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_OTHER_HOLD]
                   + tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_OTHER_CREDIT];
        if (move_other != 0 || base_other != 0
            || tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_SEQUENCE] != 0
            || perf_site_change(site) >= 50) begin
          $display("tb: site %-24s other %5d -> %5d (link %0d, vc %0d, credit %0d), %s",
                   tb_wait_pkg::site_name(site), base_other, move_other,
                   tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_OTHER_LINK],
                   tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_OTHER_HOLD],
                   tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_OTHER_CREDIT],
                   $sformatf("sequence %0d, own %0d -> %0d, no-cause %0d -> %0d",
                             tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_SEQUENCE],
                             tb_wait_pkg::per_site[0][site][tb_wait_pkg::WAIT_OWN],
                             tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_OWN],
                             tb_wait_pkg::per_site[0][site][tb_wait_pkg::WAIT_FREE],
                             tb_wait_pkg::per_site[1][site][tb_wait_pkg::WAIT_FREE]));
        end
      end
      $display("tb: monitors: %0d unmatched flits, %0d matched by destination only, %0d %s",
               tb_wait_pkg::unmatched, tb_wait_pkg::loose, tb_wait_pkg::stray_credits,
               "stray credits");
      $display("tb: monitors: shortest stay in routers %0d and %0d, in stops %0d and %0d cycles",
               tb_wait_pkg::min_delay[0], tb_wait_pkg::min_delay[1], tb_wait_pkg::min_delay[2],
               tb_wait_pkg::min_delay[3]);
      if (tb_wait_pkg::unmatched != 0 || tb_wait_pkg::stray_credits != 0) begin
        fail("wait monitors lost track of the flits, so their counts do not hold");
      end
      if (tb_wait_pkg::span(1, 0, PERF_WINDOW, tb_wait_pkg::WAIT_SEQUENCE) != 0) begin
        fail("P2 flits waited behind the commit sequence");
      end
    endtask

    static task automatic perf_move_test(move_case_e kind);
      perf_result_t    base;
      perf_result_t    moved;
      longint unsigned base_count;
      longint unsigned move_count;
      longint unsigned local_base;
      longint unsigned local_move;
      longint          delay;
      int              delayed;
      tb_wait_pkg::clear_all();
      perf_run(kind, 1'b0, base);
      apply_reset(8);
      perf_run(kind, 1'b1, moved);

      // Same cycles up to the first host write of the move
      for (int t = P2_FIRST; t < N_TILES; t++) begin
        foreach (perf_moved[t][i]) begin
          if (perf_moved[t][i] >= moved.begin_at) break;
          if (i >= perf_base[t].size() || perf_base[t][i] != perf_moved[t][i]) begin
            fail($sformatf("tile %0d: completion %0d at cycle %0d with the move, %0d without %s",
                           t, i, perf_moved[t][i], i < perf_base[t].size() ? perf_base[t][i] : 0,
                           "it, before the move starts"));
            break;
          end
        end
      end

      // Delay of the last completion both runs reach in the window, mean
      // over the P2 tiles
      delay   = 0;
      delayed = 0;
      for (int t = P2_FIRST; t < N_TILES; t++) begin
        int last;
        last = perf_base[t].size() < perf_moved[t].size() ? perf_base[t].size() - 1
                                                          : perf_moved[t].size() - 1;
        if (last >= 0) begin
          delay += longint'(perf_moved[t][last]) - longint'(perf_base[t][last]);
          delayed++;
        end
      end

      base_count = perf_count(1'b0, 0, PERF_WINDOW);
      move_count = perf_count(1'b1, 0, PERF_WINDOW);
      local_base = perf_count(1'b0, moved.begin_at, moved.done_at + PERF_LOCAL);
      local_move = perf_count(1'b1, moved.begin_at, moved.done_at + PERF_LOCAL);
      for (int t = P1_FIRST; t < P2_FIRST; t++) begin
        $display("tb: tile %0d had %0d vector requests open at the COMMIT", t, moved.open[t]);
      end
      $display("tb: move begins at window cycle %0d, COMMIT accepted at %0d, done at %0d",
               moved.begin_at, moved.commit_at, moved.done_at);
      $display("tb: FIR blocks in the window %0d without the move, %0d with it", base.blocks,
               moved.blocks);
      $display("tb: FIGURE p2_completions %0d without the move, %0d with it, loss %s, limit %0d%%",
               base_count, move_count, percent(base_count, move_count), PERF_LOSS_PCT);
      $display("tb: FIGURE p2_local_loss %s over %0d cycles, host writes to %0d after done",
               percent(local_base, local_move), moved.done_at + PERF_LOCAL - moved.begin_at,
               PERF_LOCAL);
      $display("tb: FIGURE p2_delay %0.1f cycles at the end of the window, mean of %0d tiles",
               delayed == 0 ? 0.0 : real'(delay) / real'(delayed), delayed);
      $display("tb: FIGURE move_cycles %0d limit %0d", moved.move_cycles, MOVE_LIMIT);
      $display("tb: P2 scalar round trip %s cycles over %0d without the move, %s over %0d with it",
               mean(base.latency[0], base.replies[0]), base.replies[0],
               mean(moved.latency[0], moved.replies[0]), moved.replies[0]);
      $display("tb: P2 vector round trip %s cycles over %0d without the move, %s over %0d with it",
               mean(base.latency[1], base.replies[1]), base.replies[1],
               mean(moved.latency[1], moved.replies[1]), moved.replies[1]);
      perf_waits(moved);

      if (moved.move_cycles == 0 || moved.move_cycles > MOVE_LIMIT) begin
        fail($sformatf("move of four tiles took %0d cycles", moved.move_cycles));
      end
      if (base_count == 0 || move_count * 100 < base_count * (100 - PERF_LOSS_PCT)) begin
        fail($sformatf("P2 completed %0d vector accesses with the move against %0d without",
                       move_count, base_count));
      end
      if (kind != MOVE_SCALAR) begin
        for (int t = P1_FIRST; t < P2_FIRST; t++) begin
          if (moved.open[t] == 0) begin
            fail($sformatf("tile %0d had no vector request open at the COMMIT", t));
          end
        end
      end
      finish_part_test();
    endtask

    static task automatic test_top_perf_move();
      perf_move_test(MOVE_SCALAR);
    endtask

    static task automatic test_top_perf_move_vec();
      perf_move_test(MOVE_VECTOR);
    endtask

    static task automatic test_top_perf_move_banks();
      perf_move_test(MOVE_BANKS);
    endtask

    // DMA partition layout, as layout_three writes it
    static task automatic dma_layout();
      layout_three();
      dma_part_banks[0] = bank_run(0, QUARTER);
      dma_part_log2[0]  = QUARTER_LOG2;
      dma_part_banks[1] = bank_run(P1_FIRST, QUARTER);
      dma_part_log2[1]  = QUARTER_LOG2;
      dma_part_banks[2] = bank_run(P2_FIRST, 2 * QUARTER);
      dma_part_log2[2]  = QUARTER_LOG2 + 1;
    endtask
