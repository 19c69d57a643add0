// ============================================================================
// tb_dma_tests.svh : DMA channel and register map tests
// ============================================================================

    // =========================================================================
    // Channel register access
    // =========================================================================
    static task automatic dma_setup(int channel, int part, bit dir, logic [31:0] dram_ofs,
                                    logic [31:0] shared_ofs, int unsigned words);
      reg_write(dma_reg(channel, DREG_CONFIG), 32'(part) | (32'(dir) << 8));
      reg_write(dma_reg(channel, DREG_DRAM_OFS), dram_ofs);
      reg_write(dma_reg(channel, DREG_SHARED_OFS), shared_ofs);
      reg_write(dma_reg(channel, DREG_WORDS), 32'(words));
      dma_dir[channel]       = dir;
      dma_window_lo[channel] = 40'(dram_ofs);
      dma_window_hi[channel] = 40'(dram_ofs) + 40'(64 * words);
    endtask

    static task automatic dma_start(int channel, logic [1:0] want = AXI_OKAY);
      reg_write(dma_reg(channel, DREG_CTRL), 32'h1, want);
    endtask

    static task automatic dma_wait(int channel, output logic [31:0] status,
                                   input int unsigned limit = DMA_LIMIT);
      longint unsigned start;
      start = cycle;
      do begin
        repeat (16) @(posedge clk);
        reg_read(dma_reg(channel, DREG_STATUS), status);
      end while (status[DSTAT_BUSY] && cycle - start < limit);
      if (status[DSTAT_BUSY]) fail($sformatf("DMA %0d still busy after %0d cycles", channel, limit));
      else $display("tb: DMA %0d ended in about %0d cycles, STATUS %h", channel, cycle - start, status);
    endtask

    // End state of one transfer, DMA_IRQ and IRQ_STATUS.DMA included
    static task automatic dma_expect_end(int channel, logic [31:0] status, dma_cause_e cause,
                                         logic [31:0] err_addr);
      logic [31:0] data;
      if (cause == CAUSE_NONE) begin
        if (status[2:0] != 3'b010) fail($sformatf("DMA %0d STATUS %h, expected DONE", channel, status));
      end else if (status[2:0] != 3'b100) begin
        fail($sformatf("DMA %0d STATUS %h, expected ERR", channel, status));
      end
      if (status[6:4] != 3'(cause)) begin
        fail($sformatf("DMA %0d CAUSE %0d, expected %s", channel, status[6:4], cause.name()));
      end
      reg_read(dma_reg(channel, DREG_ERR_ADDR), data);
      if (data != err_addr) fail($sformatf("DMA %0d ERR_ADDR %h, expected %h", channel, data, err_addr));
      reg_read(DMA_IRQ_REG, data);
      if (!data[channel]) fail($sformatf("DMA_IRQ %h without bit %0d", data, channel));
      reg_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_DMA]) fail($sformatf("IRQ_STATUS %h without DMA", data));
    endtask

    // Clearing DMA_IRQ must leave IRQ_STATUS.DMA set, which is cleared apart
    static task automatic dma_clear_irq(logic [3:0] channels, bit check_irq_o = 1'b0);
      logic [31:0] data;
      if (check_irq_o) begin
        reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_DMA);
        repeat (2) @(posedge clk);
        if (!irq_o) fail("irq_o low with IRQ_STATUS.DMA and its enable set");
      end
      reg_write(DMA_IRQ_REG, 32'(channels));
      reg_read(DMA_IRQ_REG, data);
      if ((data[3:0] & channels) != 0) fail($sformatf("DMA_IRQ %h after clearing %h", data, channels));
      reg_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_DMA]) fail("IRQ_STATUS.DMA cleared by a DMA_IRQ write");
      reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_DMA);
      reg_read(REG_IRQ_STATUS, data);
      if (data[IRQ_DMA]) fail("IRQ_STATUS.DMA stays set after its clear");
      if (check_irq_o) begin
        repeat (2) @(posedge clk);
        if (irq_o) fail("irq_o high after IRQ_STATUS.DMA was cleared");
        reg_write(REG_IRQ_ENABLE, 32'h3);
      end
    endtask

    static task automatic dma_run(int channel, int part, bit dir, logic [31:0] dram_ofs,
                                  logic [31:0] shared_ofs, int unsigned words, dma_cause_e cause,
                                  logic [31:0] err_addr = '0);
      logic [31:0] status;
      dma_setup(channel, part, dir, dram_ofs, shared_ofs, words);
      dma_start(channel);
      dma_wait(channel, status);
      dma_expect_end(channel, status, cause, err_addr);
      dma_clear_irq(4'(1 << channel));
    endtask

    // =========================================================================
    // Data
    // =========================================================================
    static function automatic void dma_fill(logic [31:0] dram_ofs, int unsigned words, int tag);
      for (int i = 0; i < int'(words) * 8; i++) begin
        u_dram.poke64(40'(dram_ofs) + 40'(8 * i), {8'(tag), 24'(i), $urandom()});
      end
    endfunction

    static function automatic void dma_compare_dram(logic [31:0] expect_ofs, logic [31:0] actual_ofs,
                                                    int unsigned words, string what);
      logic [63:0] want;
      logic [63:0] got;
      int          bad;
      bad = 0;
      for (int i = 0; i < int'(words) * 8; i++) begin
        want = u_dram.peek64(40'(expect_ofs) + 40'(8 * i));
        got  = u_dram.peek64(40'(actual_ofs) + 40'(8 * i));
        if (want != got) begin
          bad++;
          if (bad <= 4) begin
            fail($sformatf("%s: DRAM %h holds %h, expected %h", what, actual_ofs + 32'(8 * i), got,
                           want));
          end
        end
      end
      if (bad > 4) fail($sformatf("%s: %0d doublewords differ", what, bad));
    endfunction

    // Bank words the model saw written, placed by the window mapping
    static function automatic void dma_compare_shared(int part, logic [31:0] shared_ofs,
                                                      logic [31:0] dram_ofs, int unsigned words,
                                                      string what);
      int                 bank;
      int                 row;
      jv_ref_pkg::word_t  data;
      jv_ref_pkg::wmask_t known;
      jv_ref_pkg::word_t  want;
      int                 bad;
      bad = 0;
      for (int i = 0; i < int'(words); i++) begin
        shared_location(shared_ofs + 32'(64 * i), dma_part_banks[part], dma_part_log2[part], bank,
                        row);
        model_ref.smem_read(bank, row, data, known);
        for (int k = 0; k < 8; k++) want[64*k+:64] = u_dram.peek64(40'(dram_ofs) + 40'(64 * i + 8 * k));
        if (known != '1 || data != want) begin
          bad++;
          if (bad <= 4) begin
            fail($sformatf("%s: word %0d at bank %0d row %0d known %h, differs from DRAM %h", what, i,
                           bank, row, known, dram_ofs + 32'(64 * i)));
          end
        end
      end
      if (bad > 4) fail($sformatf("%s: %0d words differ", what, bad));
    endfunction

    // =========================================================================
    // Tests
    // =========================================================================
    // The commit of the layout waits for irq_o, so the enables come first
    static task automatic dma_begin();
      reg_write(REG_IRQ_ENABLE, 32'h3);
      dma_layout();
    endtask

    static task automatic test_dma_basic();
      logic [31:0] status;
      logic [31:0] data;
      logic [31:0] src;
      logic [31:0] dst;
      logic [31:0] shared;
      int          part;
      logic [31:0] firsts[$];
      int unsigned counts[$];
      int unsigned least;
      dma_begin();

      // Each channel in and out, starting 4 words short of a page
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        part   = c % 3;
        src    = 32'h0100_0F00 + 32'(c * 'h1_0000);
        dst    = 32'h0200_0040 + 32'(c * 'h1_0000);
        shared = 32'h0000_8000 + 32'(c * 'h4000);
        dma_fill(src, 37, c);
        dma_run(c, part, 1'b0, src, shared, 37, CAUSE_NONE);
        dma_compare_shared(part, shared, src, 37, $sformatf("channel %0d into P%0d", c, part));
        dma_run(c, part, 1'b1, dst, shared, 37, CAUSE_NONE);
        dma_compare_dram(src, dst, 37, $sformatf("channel %0d round trip", c));
        dma_bursts('0, src, 37, firsts, counts);
        least = firsts.size();
        dma_bursts('0, dst, 37, firsts, counts);
        least += firsts.size();
        if (dma_bursts_seen[c] < least) begin
          fail($sformatf("channel %0d: %0d bursts, at least %0d needed", c, dma_bursts_seen[c],
                         least));
        end
      end

      // Last words of the P0 window, an exact fit
      dma_fill(32'h0180_0000, 5, 9);
      dma_run(0, 0, 1'b0, 32'h0180_0000, P0_WINDOW - 32'd320, 5, CAUSE_NONE);
      dma_compare_shared(0, P0_WINDOW - 32'd320, 32'h0180_0000, 5, "end of the P0 window");

      // Zero words end at once without traffic
      data = 32'(dma_bursts_seen[1]);
      dma_run(1, 1, 1'b0, 32'h0100_0000, 32'h0, 0, CAUSE_NONE);
      if (dma_bursts_seen[1] != int'(data)) fail("a zero-word block issued AXI bursts");

      // A busy channel refuses its registers and a second start
      dma_fill(32'h0500_0000, 2000, 7);
      dma_setup(2, 2, 1'b0, 32'h0500_0000, 32'h0, 2000);
      dma_start(2);
      reg_write(dma_reg(2, DREG_WORDS), 32'h5, AXI_SLVERR);
      reg_write(dma_reg(2, DREG_CONFIG), 32'h1, AXI_SLVERR);
      reg_write(dma_reg(2, DREG_DRAM_OFS), 32'h40, AXI_SLVERR);
      reg_write(dma_reg(2, DREG_SHARED_OFS), 32'h40, AXI_SLVERR);
      dma_start(2, AXI_SLVERR);
      reg_read(dma_reg(2, DREG_STATUS), status);
      if (status[2:0] != 3'b001) fail($sformatf("DMA 2 STATUS %h while running", status));
      reg_read(dma_reg(2, DREG_WORDS), data);
      if (data != 2000) fail($sformatf("DMA_WORDS of a busy channel changed to %0d", data));
      reg_read(dma_reg(2, DREG_CONFIG), data);
      if (data[8:0] != 9'h002) fail($sformatf("DMA_CONFIG of a busy channel changed to %h", data));
      dma_wait(2, status);
      dma_expect_end(2, status, CAUSE_NONE, '0);
      dma_compare_shared(2, 32'h0, 32'h0500_0000, 2000, "long block into P2");
      dma_clear_irq(4'b0100, 1'b1);
      finish_part_test();
    endtask

    static task automatic test_dma_concurrent();
      logic [31:0] status;
      logic [31:0] src   [DMA_CHANNELS];
      logic [31:0] dst   [DMA_CHANNELS];
      logic [31:0] shared[DMA_CHANNELS];
      int          part  [DMA_CHANNELS];
      int unsigned words [DMA_CHANNELS];
      begin_part_test("top_reconfig");
      dma_layout();
      for (int t = 0; t < N_TILES; t++) set_role(t, (t % 4 == 3) ? MODE_DRAM : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      // Tile slots sit below 0x9000 of each window, so the blocks start at
      // 0x10000, and both blocks of P0 fit its 128 KiB window at 2x2
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        part[c]   = c % 3;
        words[c]  = 300 + 41 * c;
        src[c]    = 32'h0100_0000 + 32'(c * 'h10_0000) + 32'(c * 'h3C0);
        dst[c]    = 32'h0180_0000 + 32'(c * 'h10_0000) + 32'(c * 'h140);
        shared[c] = 32'h0001_0000 + ((c == 3) ? 32'h0000_8000 : 32'h0);
        dma_fill(src[c], words[c], 16 + c);
      end

      // All four in, then all four out
      for (int dir = 0; dir < 2; dir++) begin
        for (int c = 0; c < DMA_CHANNELS; c++) begin
          dma_setup(c, part[c], 1'(dir), (dir == 0) ? src[c] : dst[c], shared[c], words[c]);
        end
        for (int c = 0; c < DMA_CHANNELS; c++) dma_start(c);
        for (int c = 0; c < DMA_CHANNELS; c++) begin
          dma_wait(c, status);
          dma_expect_end(c, status, CAUSE_NONE, '0);
        end
        dma_clear_irq(4'hF);
        expect_progress('1, 50000, "tiles beside the channels");
      end
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        dma_compare_dram(src[c], dst[c], words[c], $sformatf("channel %0d with tile traffic", c));
      end
      stop_roles();
      finish_part_test();
    endtask

    static task automatic test_dma_bounds();
      int unsigned bursts_before;
      int unsigned foreign_before;
      dma_begin();
      bursts_before  = dma_bursts_seen[0] + dma_bursts_seen[1] + dma_bursts_seen[2] +
          dma_bursts_seen[3];
      foreign_before = model_ref.n_foreign;

      // Past the shared window of P0
      dma_run(0, 0, 1'b0, 32'h0100_0000, P0_WINDOW - 32'h40, 2, CAUSE_BOUNDS);
      dma_run(0, 0, 1'b1, 32'h0100_0000, P0_WINDOW - 32'h1_0000, 'h4001, CAUSE_BOUNDS);

      // Past the 2 GiB DRAM window
      dma_run(1, 1, 1'b0, 32'h7FFF_FFC0, 32'h0, 2, CAUSE_BOUNDS);
      dma_run(1, 1, 1'b1, 32'h7FFF_0000, 32'h0, 'h401, CAUSE_BOUNDS);

      // Partition entries that are not valid
      dma_run(2, 3, 1'b0, 32'h0100_0000, 32'h0, 1, CAUSE_BOUNDS);
      dma_run(3, N_PARTS - 1, 1'b1, 32'h0100_0000, 32'h0, 1, CAUSE_BOUNDS);

      if (dma_bursts_seen[0] + dma_bursts_seen[1] + dma_bursts_seen[2] + dma_bursts_seen[3] !=
          bursts_before) begin
        fail("a block that failed its bounds check issued AXI bursts");
      end
      if (model_ref.n_foreign != foreign_before) begin
        fail($sformatf("%0d bank requests from blocks that failed their bounds check",
                       model_ref.n_foreign - foreign_before));
      end

      // A block without DRAM access in its partition
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), P1_TILES, 1'b0);
      begin
        longint unsigned cycles;
        commit(PRES_OK, cycles);
      end
      dma_run(1, 1, 1'b0, 32'h0100_0000, 32'h0, 1, CAUSE_BOUNDS);
      if (model_ref.n_foreign != foreign_before) fail("bank request from a partition without DRAM");

      // The same channel then runs clean
      dma_fill(32'h0100_0000, 16, 3);
      dma_run(0, 0, 1'b0, 32'h0100_0000, P0_WINDOW - 32'h400, 16, CAUSE_NONE);
      dma_compare_shared(0, P0_WINDOW - 32'h400, 32'h0100_0000, 16, "block after a bounds error");
      finish_part_test();
    endtask

    static task automatic test_dma_axi_error();
      logic [31:0] expect_ofs;
      logic [39:0] lo;
      dma_begin();

      // SLVERR on a read in the third burst
      lo = 40'h0300_0000 + 40'(20 * 64);
      u_dram.add_error_range(lo, lo + 40'd64, AXI_SLVERR);
      if (!dma_error_burst('0, 32'h0300_0000, 40, lo, lo + 40'd64, expect_ofs)) fail("no error burst");
      dma_fill(32'h0300_0000, 40, 1);
      dma_run(1, 1, 1'b0, 32'h0300_0000, 32'h0, 40, CAUSE_AXI, expect_ofs);

      // DECERR on a write in the fourth burst
      lo = 40'h0310_0000 + 40'(30 * 64);
      u_dram.add_error_range(lo, lo + 40'd64, AXI_DECERR);
      if (!dma_error_burst('0, 32'h0310_0000, 40, lo, lo + 40'd64, expect_ofs)) fail("no error burst");
      dma_fill(32'h0320_0000, 40, 2);
      dma_run(2, 2, 1'b0, 32'h0320_0000, 32'h0, 40, CAUSE_NONE);
      dma_run(2, 2, 1'b1, 32'h0310_0000, 32'h0, 40, CAUSE_AXI, expect_ofs);
      dma_compare_dram(32'h0320_0000, 32'h0310_0000, 24, "words ahead of the failing burst");

      // START clears the error state and the channel runs clean
      dma_fill(32'h0330_0000, 24, 3);
      dma_run(1, 1, 1'b0, 32'h0330_0000, 32'h4000, 24, CAUSE_NONE);
      dma_compare_shared(1, 32'h4000, 32'h0330_0000, 24, "block after an AXI error");
      finish_part_test();
    endtask

    // DECERR on a read in the second burst stops the channel as SLVERR does
    static task automatic test_dma_read_decerr();
      logic [31:0] expect_ofs;
      logic [39:0] lo;
      dma_begin();
      lo = 40'h0300_0000 + 40'(12 * 64);
      u_dram.add_error_range(lo, lo + 40'd64, AXI_DECERR);
      if (!dma_error_burst('0, 32'h0300_0000, 40, lo, lo + 40'd64, expect_ofs)) fail("no error burst");
      dma_fill(32'h0300_0000, 40, 1);
      dma_run(1, 1, 1'b0, 32'h0300_0000, 32'h0, 40, CAUSE_AXI, expect_ofs);

      dma_fill(32'h0330_0000, 24, 3);
      dma_run(1, 1, 1'b0, 32'h0330_0000, 32'h4000, 24, CAUSE_NONE);
      dma_compare_shared(1, 32'h4000, 32'h0330_0000, 24, "block after a DECERR");
      finish_part_test();
    endtask

    static task automatic test_dma_backpressure();
      logic [31:0] status;
      dma_begin();
      dma_fill(32'h0100_0000, 400, 4);

      // Stall windows opened while each direction runs
      dma_setup(0, 0, 1'b0, 32'h0100_0000, 32'h0001_0000, 400);
      dma_start(0);
      repeat (300) @(posedge clk);
      axi_stall_start(2000);
      dma_wait(0, status);
      dma_expect_end(0, status, CAUSE_NONE, '0);
      dma_clear_irq(4'b0001);
      dma_compare_shared(0, 32'h0001_0000, 32'h0100_0000, 400, "in under back-pressure");

      dma_setup(3, 0, 1'b1, 32'h0140_0040, 32'h0001_0000, 400);
      dma_start(3);
      repeat (300) @(posedge clk);
      axi_stall_start(2000);
      dma_wait(3, status);
      dma_expect_end(3, status, CAUSE_NONE, '0);
      dma_clear_irq(4'b1000);
      dma_compare_dram(32'h0100_0000, 32'h0140_0040, 400, "out under back-pressure");
      if (status[DSTAT_HELD]) fail("HELD set without a commit");
      finish_part_test();
    endtask

    // Channel 0 is bound to P2, the largest window at either size, and the
    // commit moves the last tile of P1 into P0
    static task automatic test_dma_commit_other();
      localparam int WORDS = 4000;
      logic [31:0]     status;
      longint unsigned cycles;
      longint unsigned base_gap;
      dma_begin();
      dma_fill(32'h0400_0000, WORDS, 5);

      // Gap between bursts of channel 0 before and during a P0/P1 commit
      dma_setup(0, 2, 1'b0, 32'h0400_0000, 32'h0, WORDS);
      dma_start(0);
      repeat (200) @(posedge clk);
      dma_gap_max[0] = 0;
      dma_gap_watch  = 1'b1;
      repeat (3000) @(posedge clk);
      base_gap       = dma_gap_max[0];
      dma_gap_max[0] = 0;
      part_members(0, P0_TILES | tile_bit(P2_FIRST - 1));
      part_members(1, P1_TILES & ~tile_bit(P2_FIRST - 1));
      commit(PRES_OK, cycles);
      dma_gap_watch = 1'b0;
      $display("tb: channel 0 burst gap %0d before, %0d during the commit", base_gap, dma_gap_max[0]);
      if (dma_gap_max[0] > 2 * base_gap + DMA_GAP_SLACK) begin
        fail($sformatf("channel 0 stalls %0d cycles in a commit of other partitions",
                       dma_gap_max[0]));
      end
      reg_read(dma_reg(0, DREG_STATUS), status);
      if (!status[DSTAT_BUSY]) fail("channel 0 ended before the commit was measured");
      if (status[DSTAT_HELD]) fail("channel 0 HELD by a commit of other partitions");
      dma_wait(0, status);
      dma_expect_end(0, status, CAUSE_NONE, '0);
      dma_clear_irq(4'b0001);
      dma_compare_shared(2, 32'h0, 32'h0400_0000, WORDS, "block across the commit");
      finish_part_test();
    endtask

    // =========================================================================
    // Array reset under DMA and tile traffic
    // =========================================================================
    // Answer limit of an AXI4-Lite access (Julier-VPU Interface, section 3.1)
    localparam int unsigned AXIL_ANSWER_LIMIT = 16;

    // Cycles from a handshake in the first cycle to the first R and B valid.
    // Valids are sampled on the falling edge, where the array holds them.
    static task automatic axil_answer_cycles(output int unsigned read_cycles,
                                             output int unsigned write_cycles);
      read_cycles  = 0;
      write_cycles = 0;
      for (int unsigned n = 1; n <= 4 * AXIL_ANSWER_LIMIT; n++) begin
        @(negedge clk);
        if (read_cycles == 0 && s_axil_rvalid) read_cycles = n - 1;
        if (write_cycles == 0 && s_axil_bvalid) write_cycles = n - 1;
        if (read_cycles != 0 && write_cycles != 0) break;
      end
      if (read_cycles == 0) read_cycles = 4 * AXIL_ANSWER_LIMIT;
      if (write_cycles == 0) write_cycles = 4 * AXIL_ANSWER_LIMIT;
    endtask
    static task automatic test_top_reset_dma();
      localparam int          WORDS  = 1000;
      localparam logic [31:0] SHARED = 32'h0001_0000;
      logic [31:0]  status;
      logic [31:0]  data;
      logic [1:0]   resp;
      logic [1:0]   start_resp;
      logic [31:0]  src;
      logic [31:0]  dst;
      int unsigned  bursts_at_release;
      int unsigned  reads_at_release;
      int unsigned  writes_at_release;
      int unsigned  waited;
      int unsigned  read_cycles;
      int unsigned  write_cycles;
      string        first_access;
      jv_ref_regmap shadow;
      begin_part_test("top_reconfig");
      dma_layout();
      for (int t = 0; t < N_TILES; t++) set_role(t, (t % 4 == 3) ? MODE_DRAM : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      // Channels 0 and 1 in, 2 and 3 out, each long enough to be cut
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        src = 32'h0100_0000 + 32'(c * 'h10_0000);
        dma_fill(src, WORDS, 32 + c);
        dma_setup(c, c % 3, 1'(c / 2), src, SHARED, WORDS);
      end
      for (int c = 0; c < DMA_CHANNELS; c++) dma_start(c);
      waited = 0;
      while ((dma_bursts_seen[0] == 0 || dma_bursts_seen[1] == 0 || dma_bursts_seen[2] == 0
              || dma_bursts_seen[3] == 0) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail("a channel issued no burst before the reset");
      repeat ($urandom_range(400)) @(posedge clk);
      while (u_dram.ar_q.size() + u_dram.wr_out.size() + int'(u_dram.r_busy) == 0
             && waited < 40000) begin
        @(posedge clk);
        waited++;
      end
      $display("tb: reset at cycle %0d, %0d reads and %0d writes open, bursts %0d %0d %0d %0d",
               cycle, u_dram.ar_q.size() + int'(u_dram.r_busy), u_dram.wr_out.size(),
               dma_bursts_seen[0], dma_bursts_seen[1], dma_bursts_seen[2], dma_bursts_seen[3]);
      if (u_dram.ar_q.size() + u_dram.wr_out.size() + int'(u_dram.r_busy) == 0) begin
        fail("no AXI traffic in flight to reset into");
      end

      rst_ni <= 1'b0;
      repeat (4 + $urandom_range(8)) @(posedge clk);
      rst_ni <= 1'b1;

      // Any DMA burst from here on lies outside every block
      for (int c = 0; c < DMA_CHANNELS; c++) begin
        dma_window_lo[c] = '0;
        dma_window_hi[c] = '0;
      end
      @(posedge clk);
      @(posedge clk);
      bursts_at_release = dma_bursts_seen[0] + dma_bursts_seen[1] + dma_bursts_seen[2] +
          dma_bursts_seen[3];
      reads_at_release  = u_dram.n_reads;
      writes_at_release = u_dram.n_writes;

      // First cycle after the reset ends: a status read and a start of the
      // channel's reset block, which has no words. +first_access=read or
      // write presents only that one in the first cycle, and late presents
      // both together 200 cycles later, for triage.
      if (!$value$plusargs("first_access=%s", first_access)) first_access = "both";
      if (first_access == "late") repeat (200) @(posedge clk);
      u_host.no_delay = 1'b1;
      if (first_access == "read") begin
        u_host.read(dma_reg(1, DREG_STATUS), data, resp);
        u_host.write(dma_reg(0, DREG_CTRL), 32'h1, start_resp);
      end else if (first_access == "write") begin
        u_host.write(dma_reg(0, DREG_CTRL), 32'h1, start_resp);
        u_host.read(dma_reg(1, DREG_STATUS), data, resp);
      end else begin
        fork
          u_host.read(dma_reg(1, DREG_STATUS), data, resp);
          u_host.write(dma_reg(0, DREG_CTRL), 32'h1, start_resp);
          axil_answer_cycles(read_cycles, write_cycles);
        join
        $display("tb: status read answered %0d and start %0d cycles after the handshake",
                 read_cycles, write_cycles);
        if (read_cycles > AXIL_ANSWER_LIMIT || write_cycles > AXIL_ANSWER_LIMIT) begin
          fail($sformatf("read and start answered after %0d and %0d cycles, limit %0d",
                         read_cycles, write_cycles, AXIL_ANSWER_LIMIT));
        end
      end
      u_host.no_delay = 1'b0;
      if ((first_access == "both" || first_access == "read") && !first_arvalid) begin
        fail("status read not presented in the first cycle after reset");
      end
      if ((first_access == "both" || first_access == "write")
          && (!first_awvalid || !first_wvalid)) begin
        fail("DMA start not presented in the first cycle after reset");
      end
      if (resp != AXI_OKAY || data != '0) begin
        fail($sformatf("DMA_STATUS[1] after reset: resp %0d data %h", resp, data));
      end
      if (start_resp != AXI_OKAY) fail($sformatf("DMA start after reset answered %0d", start_resp));
      dma_wait(0, status);
      dma_expect_end(0, status, CAUSE_NONE, '0);
      dma_clear_irq(4'b0001);

      // Reset values, the started channel's STATUS aside, and the table
      shadow = new(MESH_COLS, MESH_ROWS);
      for (int offset = 0; offset < 'h5000; offset += 4) begin
        reg_desc_t d;
        d = shadow.describe(16'(offset));
        if (d.access == ACC_OTHER || 16'(offset) == dma_reg(0, DREG_STATUS)) continue;
        regmap_access(shadow, 16'(offset), 1'b0, '0, '0);
      end
      read_table();

      // Nothing of the old transfers or tile programs reaches the AXI port
      if (dma_bursts_seen[0] + dma_bursts_seen[1] + dma_bursts_seen[2] + dma_bursts_seen[3]
          != bursts_at_release) begin
        fail("DMA bursts after the reset without a block");
      end
      if (u_dram.n_reads != reads_at_release || u_dram.n_writes != writes_at_release) begin
        fail($sformatf("%0d AXI reads and %0d writes after the reset before any start",
                       u_dram.n_reads - reads_at_release, u_dram.n_writes - writes_at_release));
      end

      // The reset table has one partition over every bank
      dma_part_banks[0] = bank_run(0, N_TILES);
      dma_part_log2[0]  = NODES_LOG2;
      begin_part_test("top_reconfig");
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_CHECKED);
      start_roles('1);
      src = 32'h0600_0000;
      dst = 32'h0680_0000;
      dma_fill(src, 300, 40);
      dma_run(2, 0, 1'b0, src, 32'h0004_0000, 300, CAUSE_NONE);
      dma_compare_shared(0, 32'h0004_0000, src, 300, "block in after the reset");
      dma_run(3, 0, 1'b1, dst, 32'h0004_0000, 300, CAUSE_NONE);
      dma_compare_dram(src, dst, 300, "block out after the reset");
      wait_progress('1, 20, 100000, "tiles after the reset");
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Register map
    // =========================================================================
    static task automatic regmap_access(jv_ref_regmap shadow, logic [15:0] addr, bit write,
                                        logic [31:0] wdata, logic [3:0] strb);
      reg_desc_t   d;
      logic [31:0] want;
      logic [31:0] data;
      logic [1:0]  want_resp;
      logic [1:0]  resp;
      d = shadow.describe(addr);
      if (write) begin
        want_resp = shadow.write(addr, wdata, strb);
        u_host.write(addr, wdata, resp, strb);
        if (resp != want_resp) begin
          fail($sformatf("write %h strb %h to %h (%s) answered %0d, expected %0d", wdata, strb, addr,
                         d.name, resp, want_resp));
        end
      end else begin
        shadow.read(addr, want, want_resp);
        u_host.read(addr, data, resp);
        if (resp != want_resp || (data & d.checked) != (want & d.checked)) begin
          fail($sformatf("read of %h (%s): %0d %h, expected %0d %h", addr, d.name, resp, data,
                         want_resp, want));
        end
      end
    endtask

    static task automatic test_axil_map_random();
      jv_ref_regmap shadow;
      logic [15:0]  mapped[$];
      logic [15:0]  addr;
      logic [31:0]  wdata;
      reg_desc_t    d;
      int unsigned  operations;
      shadow = new(MESH_COLS, MESH_ROWS);
      if (!$value$plusargs("map_ops=%d", operations)) operations = 4000;

      // Reset values, every word of the map below 0x5000
      for (int offset = 0; offset < 'h5000; offset += 4) begin
        d = shadow.describe(16'(offset));
        if (d.access == ACC_OTHER) continue;
        if (d.access != ACC_UNMAPPED) mapped.push_back(16'(offset));
        regmap_access(shadow, 16'(offset), 1'b0, '0, '0);
      end
      for (int offset = 'h5000; offset < 'h10000; offset += 'h7C) begin
        regmap_access(shadow, 16'(offset & 'hFFFC), 1'b0, '0, '0);
      end
      $display("tb: %0d mapped registers read at reset", mapped.size());

      // Random accesses, awaddr[1:0] random
      for (int i = 0; i < int'(operations); i++) begin
        if ($urandom_range(99) < 75) addr = mapped[$urandom_range(mapped.size() - 1)];
        else addr = 16'($urandom());
        addr[1:0] = 2'($urandom());
        d = shadow.describe(addr);
        if (d.access == ACC_OTHER) continue;
        wdata = $urandom();

        // Actions are left out because they start tiles and channels
        if (d.name.substr(0, 8) == "TILE_CTRL") wdata = '0;
        if (d.name.substr(0, 7) == "DMA_CTRL") wdata[0] = 1'b0;
        regmap_access(shadow, addr, $urandom_range(1), wdata, 4'($urandom()));
      end

      // Final sweep of the mapped registers
      foreach (mapped[i]) regmap_access(shadow, mapped[i], 1'b0, '0, '0);
      if (irq_o) fail("irq_o high after register accesses alone");
    endtask
