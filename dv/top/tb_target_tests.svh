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
      localparam int MOVE_ATTEMPTS = 4;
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
      // tile then moves back and the move is tried again.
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

    // Throughput of P2's FIR stream over one window, with and without a move
    // of four tiles from P1 to P0 inside it

    static task automatic perf_run(bit with_move, output longint unsigned blocks,
                                   output longint unsigned move_cycles);
      logic [63:0] earlier[N_TILES];
      begin_part_test("top_perf_move");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        u_dram.poke64(role_addr(t, R_MODE), t >= 8 ? PERF_FIR : (t >= 4 ? PERF_FREE : 64'd0));
        u_dram.poke64(role_addr(t, R_STOP), 64'd0);
        u_dram.poke64(role_addr(t, R_PROGRESS), 64'd0);
      end
      start_roles(tile_run(4, 12));
      wait_progress(tile_run(8, 8), 2, 200000, "FIR start");
      for (int t = 0; t < N_TILES; t++) earlier[t] = progress(t);
      move_cycles = 0;
      fork
        repeat (PERF_WINDOW) @(posedge clk);
        if (with_move) begin
          repeat (PERF_WINDOW / 4) @(posedge clk);
          part_members(0, tile_run(0, 8));
          part_members(1, '0);
          commit(PRES_OK, move_cycles);
        end
      join
      blocks = 0;
      for (int t = 8; t < N_TILES; t++) blocks += progress(t) - earlier[t];
      $display("tb: %0d FIR blocks in the window, move %0d cycles", blocks, move_cycles);
      stop_roles();
    endtask

    static task automatic test_top_perf_move();
      longint unsigned base_blocks;
      longint unsigned move_blocks;
      longint unsigned move_cycles;
      longint unsigned unused;
      perf_run(1'b0, base_blocks, unused);
      $display("tb: FIGURE fir_blocks %0d without the move", base_blocks);
      apply_reset(8);
      perf_run(1'b1, move_blocks, move_cycles);
      $display("tb: FIGURE move_cycles %0d limit %0d", move_cycles, MOVE_LIMIT);
      $display("tb: FIGURE fir_blocks %0d without the move, %0d with it, loss limit %0d%%",
               base_blocks, move_blocks, PERF_LOSS_PCT);
      if (move_cycles == 0 || move_cycles > MOVE_LIMIT) begin
        fail($sformatf("move of four tiles took %0d cycles", move_cycles));
      end
      if (base_blocks == 0 || move_blocks * 100 < base_blocks * (100 - PERF_LOSS_PCT)) begin
        fail($sformatf("FIR throughput %0d blocks with the move against %0d without", move_blocks,
                       base_blocks));
      end
      finish_part_test();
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
