// ============================================================================
// tb_vc_tests.svh : Request VC separation at node 0
// ============================================================================

    // =========================================================================
    // Helpers
    // =========================================================================
    static function automatic int unsigned vc_sys_in_full();
      return tb_vc_pkg::full_streak[tb_vc_pkg::LINK_SYS_IN][0][1];
    endfunction

    static function automatic int unsigned vc_inject_open();
      return tb_vc_pkg::open_streak[tb_vc_pkg::LINK_STOP_INJECT][0][1];
    endfunction

    static function automatic int unsigned vc_dma_reads();
      return tb_vc_pkg::read_heads[tb_vc_pkg::LINK_SYS_OUT][0][0];
    endfunction

    // =========================================================================
    // DMA claim against a DRAM write held in the stop
    // =========================================================================
    // Channel 0 of P2 moves a block from shared memory to DRAM with AXI writes
    // stalled, so it stops sending bank reads after its buffer fills while it
    // still claims the block's last line. The P2 tiles store to that line
    // until the system port's wait entries are full and its VC 1 input stops.
    // Tile 0 of P0 then streams 64-byte DRAM writes, whose head flits enter
    // router (0,0) while their tails stay in the stop. When the writes are
    // released, the channel's next bank read must still leave node 0 on VC 0.
    static task automatic test_vc_dma_claim_hang();
      localparam int          CHANNEL      = 0;
      localparam int          CLAIM_PART   = 2;
      localparam int          WRITER       = 0;
      localparam int          ROLE_CLAIM   = 1;
      localparam int          ROLE_WRITER  = 2;
      localparam int          WORDS        = 512;
      localparam logic [31:0] SOURCE       = 32'h0500_0000;
      localparam logic [31:0] TARGET       = 32'h0510_0000;
      localparam logic [31:0] LINE         = TARGET + 32'(64 * (WORDS - 1));
      localparam logic [31:0] SHARED       = 32'h0000_4000;
      localparam logic [31:0] WRITE_AREA   = 32'h0520_0000;
      localparam int          STORES       = 6;
      localparam int          WAIT_ENTRIES = 4;
      localparam int          WRITES       = 512;
      localparam int          MBOX_P0      = 0;
      localparam int          MBOX_P2      = 4 * CLAIM_PART;
      localparam int unsigned SETTLE       = 200;
      localparam int unsigned STATE_LIMIT  = 20000;
      localparam int unsigned HANG_LIMIT   = 40000;
      logic [N_TILES-1:0] claimers;
      logic [31:0]        status;
      logic [63:0]        want;
      logic [63:0]        got;
      int unsigned        held_reads;
      int unsigned        passing;
      int unsigned        bad;
      longint unsigned    start;
      bit                 reached;
      claimers = tile_bit(P2_FIRST) | tile_bit(P2_FIRST + 1);

      begin_part_test("vc_claim_hang");
      dma_layout();

      // Shared block filled through the channel
      dma_fill(SOURCE, WORDS, 41);
      dma_run(CHANNEL, CLAIM_PART, 1'b0, SOURCE, SHARED, WORDS, CAUSE_NONE);
      dma_compare_shared(CLAIM_PART, SHARED, SOURCE, WORDS, "block into P2");

      // Roles, and the writer's loop warmed in its instruction cache
      set_role(WRITER, ROLE_WRITER, longint'(WRITE_AREA), WRITES);
      for (int t = 0; t < N_TILES; t++) begin
        if (claimers[t]) set_role(t, ROLE_CLAIM, longint'(LINE), STORES);
      end
      start_roles(claimers | tile_bit(WRITER));
      wait_progress(claimers | tile_bit(WRITER), 0, 100000, "roles parked");
      host_send(MBOX_P0, 32'h0, 32'h1);
      wait_progress(tile_bit(WRITER), 2, 100000, "warm pass of the writer");

      // Channel held by the write stall
      tb_vc_pkg::write_stall = 1'b1;
      wait (tb_vc_pkg::write_stalled);
      tb_vc_pkg::watch_line = 40'(LINE);
      dma_setup(CHANNEL, CLAIM_PART, 1'b1, TARGET, SHARED, WORDS);
      dma_start(CHANNEL);
      model_ref.dma_order_start(CHANNEL, 1'b1, longint'(TARGET), WORDS);
      start = cycle;
      do begin
        held_reads = vc_dma_reads();
        repeat (SETTLE) @(posedge clk);
      end while (vc_dma_reads() != held_reads && cycle - start < STATE_LIMIT);
      $display("tb: channel %0d holds after %0d bank reads of %0d", CHANNEL, held_reads, WORDS);
      if (held_reads == 0 || held_reads >= WORDS) begin
        fail($sformatf("channel held after %0d bank reads, so the last line is not claimed",
                       held_reads));
      end

      // Claimed stores fill the wait entries and stop VC 1 at the system port.
      // The input stops with one more request to the line than there are
      // wait entries.
      for (int t = 0; t < N_TILES; t++) if (claimers[t]) host_send(MBOX_P2, 32'h0, 32'(t));
      start = cycle;
      do begin
        reached = tb_vc_pkg::line_heads[tb_vc_pkg::LINK_SYS_IN][0] > WAIT_ENTRIES
            && vc_sys_in_full() >= SETTLE;
        if (!reached) repeat (8) @(posedge clk);
      end while (!reached && cycle - start < STATE_LIMIT);
      if (!reached) begin
        fail($sformatf("system port VC 1 input not stopped: %0d requests to the line, full %0d cycles",
                       tb_vc_pkg::line_heads[tb_vc_pkg::LINK_SYS_IN][0], vc_sys_in_full()));
      end else begin
        $display("tb: cycle %0d: %0d requests to line %h reached the system port, VC 1 input full",
                 cycle, tb_vc_pkg::line_heads[tb_vc_pkg::LINK_SYS_IN][0], LINE);
      end

      // Writer packet open on VC 1 of the node 0 injection link
      host_send(MBOX_P0, 32'h0, 32'h2);
      start = cycle;
      do begin
        reached = vc_inject_open() >= SETTLE;
        if (!reached) repeat (8) @(posedge clk);
      end while (!reached && cycle - start < STATE_LIMIT);
      if (!reached) fail("no VC 1 packet held open on the node 0 injection link");
      else $display("tb: cycle %0d: VC 1 packet open on the node 0 injection link", cycle);

      // Writes released, and the channel must finish
      passing = tb_vc_pkg::passing_heads[tb_vc_pkg::LINK_STOP_INJECT][0][0];
      tb_vc_pkg::write_stall = 1'b0;
      wait (!tb_vc_pkg::write_stalled);
      $display("tb: cycle %0d: AXI writes released", cycle);
      start = cycle;
      do begin
        repeat (64) @(posedge clk);
        reg_read(dma_reg(CHANNEL, DREG_STATUS), status);
      end while (status[DSTAT_BUSY] && cycle - start < HANG_LIMIT);
      $display("tb: FIGURE vc_dma_claim_hang %0d VC 0 heads passed the open VC 1 packet at node 0 after the release, node 0 VC 1 packet open %0d cycles",
               tb_vc_pkg::passing_heads[tb_vc_pkg::LINK_STOP_INJECT][0][0] - passing,
               vc_inject_open());
      if (status[DSTAT_BUSY]) begin
        fail($sformatf("hang: channel %0d busy %0d cycles after the release, %0d of %0d bank reads sent, node 0 VC 1 packet open %0d cycles, system port VC 1 input full %0d cycles",
                       CHANNEL, HANG_LIMIT, vc_dma_reads(), WORDS, vc_inject_open(),
                       vc_sys_in_full()));
        return;
      end
      $display("tb: channel %0d ended %0d cycles after the release", CHANNEL, cycle - start);
      dma_expect_end(CHANNEL, status, CAUSE_NONE, '0);
      dma_clear_irq(4'(1 << CHANNEL));
      model_ref.dma_order_end(CHANNEL);

      // Stores and writes complete
      wait_progress(claimers, 1, HANG_LIMIT, "stores to the claimed line");
      wait_progress(tile_bit(WRITER), 3, HANG_LIMIT, "writer stream");

      // Block in DRAM, the claimed line with the last store of each tile
      dma_compare_dram(SOURCE, TARGET, WORDS - 1, "block out of P2");
      bad = 0;
      for (int k = 0; k < 8; k++) begin
        want = u_dram.peek64(40'(SOURCE) + 40'(64 * (WORDS - 1) + 8 * k));
        if (k < 2) want = (64'(P2_FIRST + k) << 56) | 64'(STORES);
        got = u_dram.peek64(40'(LINE) + 40'(8 * k));
        if (got != want) begin
          bad++;
          fail($sformatf("claimed line doubleword %0d holds %h, expected %h", k, got, want));
        end
      end

      // Writer stream, doubleword k of step i holding 0xA0, i and k
      for (int i = 0; i < WRITES && bad < 4; i++) begin
        for (int k = 0; k < 8; k++) begin
          want = (64'hA0 << 56) | (64'(i) << 8) | 64'(k);
          got  = u_dram.peek64(40'(WRITE_AREA) + 40'(64 * i + 8 * k));
          if (got != want) begin
            bad++;
            fail($sformatf("writer step %0d doubleword %0d holds %h, expected %h", i, k, got, want));
          end
        end
      end
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Bank reads behind a fetch from the stalled DRAM port
    // =========================================================================
    // Tile 0 of P0 runs four bursts unloaded, each 64 strided 8-byte reads of
    // its bank dispatched just before a jump to a return line fetched from
    // DRAM. The fifth burst waits on a mailbox in its cached line while the
    // P2 tiles stream DRAM writes and AXI READY is held low. Once VC 1 has
    // backed up, the host releases the burst, whose four posted DRAM stores
    // leave tile 0's own VC 1 without a credit ahead of its reads and its
    // fetch. Every read of the fifth burst must complete within the stall,
    // and its latency must stay within LATENCY_MARGIN cycles of the longest
    // unloaded one.
    static task automatic test_vc_bank_reads();
      localparam int          READER         = 0;
      localparam int          ROLE_READER    = 1;
      localparam int          ROLE_WRITER    = 2;
      localparam int          BURST_READS    = 64;
      localparam int          BASE_BURSTS    = 4;
      localparam int unsigned STALL          = 8000;
      localparam int unsigned BACKUP         = 2000;
      localparam int unsigned LATENCY_MARGIN = 8;
      localparam logic [31:0] RESULTS        = 32'h0530_0000;
      localparam logic [31:0] WRITE_AREA     = 32'h0540_0000;
      localparam int          READY_MARK     = 10;
      localparam int          DONE_MARK      = 20;
      logic [N_TILES-1:0] writers;
      int unsigned        base_max;
      int unsigned        stall_max;
      int unsigned        stall_reads;
      logic [31:0]        return_line;
      writers = tile_bit(P2_FIRST) | tile_bit(P2_FIRST + 1);

      begin_part_test("vc_bank_reads");
      dma_layout();
      for (int p = 1; p < tb_vc_pkg::N_PHASES; p++) tb_vc_pkg::clear_phase(p);

      // Unloaded bursts
      set_role(READER, ROLE_READER, longint'(RESULTS));
      for (int t = 0; t < N_TILES; t++) begin
        if (writers[t]) set_role(t, ROLE_WRITER, longint'(WRITE_AREA) + longint'('h1_0000 * t));
      end
      tb_vc_pkg::phase = 1;
      start_roles(tile_bit(READER));
      wait_progress(tile_bit(READER), READY_MARK - 1, 200000, "unloaded bursts");
      tb_vc_pkg::phase = 0;

      // DRAM writes of P2 with the last burst parked, then the stall
      start_roles(writers);
      wait_progress(writers, 50, 100000, "P2 DRAM writes");
      if (tb_vc_pkg::fetch_open[READER] != 0 || progress(READER) != READY_MARK) begin
        fail($sformatf("reader not parked in its last burst: progress %0d, %0d fetches open",
                       progress(READER), tb_vc_pkg::fetch_open[READER]));
      end
      return_line = 32'(role_word(READER, R_RESULT));
      axi_stall_start(STALL);
      wait (axi_stalled);
      $display("tb: cycle %0d: AXI READY low for %0d cycles", cycle, STALL);
      repeat (BACKUP) @(posedge clk);
      if (refills_of(return_line) != 0) begin
        fail($sformatf("return line %h of the last burst fetched before the burst", return_line));
      end
      tb_vc_pkg::phase = 2;
      host_send(0, 32'h0, 32'h1);
      $display("tb: cycle %0d: last burst released", cycle);
      wait (!axi_stalled);
      tb_vc_pkg::phase = 3;
      $display("tb: cycle %0d: AXI READY released", cycle);

      // Figures of the unloaded bursts and of the last one
      base_max    = tb_vc_pkg::vlsu_max[READER][1];
      stall_max   = tb_vc_pkg::vlsu_max[READER][2];
      stall_reads = tb_vc_pkg::vlsu_reads[READER][2];
      $display("tb: FIGURE vc_bank_reads unloaded %0d reads, latency min %0d mean %0.1f max %0d",
               tb_vc_pkg::vlsu_reads[READER][1], tb_vc_pkg::vlsu_min[READER][1],
               real'(tb_vc_pkg::vlsu_sum[READER][1]) / real'(tb_vc_pkg::vlsu_reads[READER][1]),
               base_max);
      $display("tb: FIGURE vc_bank_reads stalled %0d reads presented, %0d done, latency min %0d mean %0.1f max %0d, bound %0d",
               tb_vc_pkg::vlsu_presented[READER][2], stall_reads,
               stall_reads == 0 ? 0 : tb_vc_pkg::vlsu_min[READER][2],
               real'(tb_vc_pkg::vlsu_sum[READER][2]) / real'(stall_reads == 0 ? 1 : stall_reads),
               stall_max, base_max + LATENCY_MARGIN);
      $display("tb: FIGURE vc_bank_reads stalled %0d scalar requests taken, %0d cycles refused, own VC 1 fill %0d, %0d reads taken without a VC 1 credit, %0d done during a fetch, longest fetch %0d cycles, fetch refused %0d cycles",
               tb_vc_pkg::lsu_taken[READER][2], tb_vc_pkg::lsu_refused[READER][2],
               tb_vc_pkg::tile_vc1_max[READER][2], tb_vc_pkg::vlsu_no_credit[READER][2],
               tb_vc_pkg::vlsu_in_fetch[READER][2], tb_vc_pkg::fetch_longest[READER][2],
               tb_vc_pkg::fetch_refused[READER][2]);
      if (tb_vc_pkg::vlsu_reads[READER][1] != BASE_BURSTS * BURST_READS) begin
        fail($sformatf("%0d unloaded reads, expected %0d", tb_vc_pkg::vlsu_reads[READER][1],
                       BASE_BURSTS * BURST_READS));
      end

      // The return line was fetched in the stall, and tile 0's own VC 1 ran
      // out of credit
      if (refills_of(return_line) == 0) begin
        fail($sformatf("return line %h of the last burst not fetched in the stall", return_line));
      end
      if (tb_vc_pkg::tile_vc1_max[READER][2] < jv_pkg::VC_DEPTH) begin
        fail($sformatf("tile %0d VC 1 fill only %0d in the stall, its VC 1 never ran out of credit",
                       READER, tb_vc_pkg::tile_vc1_max[READER][2]));
      end

      // Reads of the last burst, each while the fetch waited
      if (stall_reads != BURST_READS) begin
        fail($sformatf("%0d of %0d bank reads completed in the stall (%0d presented)", stall_reads,
                       BURST_READS, tb_vc_pkg::vlsu_presented[READER][2]));
      end else if (tb_vc_pkg::vlsu_in_fetch[READER][2] != BURST_READS) begin
        fail($sformatf("only %0d of %0d bank reads completed while the fetch waited",
                       tb_vc_pkg::vlsu_in_fetch[READER][2], BURST_READS));
      end
      if (stall_max > base_max + LATENCY_MARGIN) begin
        fail($sformatf("bank read latency %0d cycles in the stall, bound %0d", stall_max,
                       base_max + LATENCY_MARGIN));
      end

      wait_progress(tile_bit(READER), DONE_MARK - 1, 100000, "reader checks");
      stop_roles();
      finish_part_test();
    endtask
