// ============================================================================
// tb_reconfig_tests.svh : Moves, gating, commit errors and random tables
// ============================================================================

    // =========================================================================
    // Moves, bank changes and gating
    // =========================================================================
    static task automatic test_top_move(int first, int count);
      longint unsigned    cycles;
      logic [N_TILES-1:0] moved;
      logic [N_TILES-1:0] others;
      begin_part_test("top_reconfig");
      layout_three();
      moved  = tile_run(first, count);
      others = ~moved;
      for (int t = 0; t < N_TILES; t++) set_role(t, moved[t] ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      // Out of P1 into P0 and back, the moved tiles running
      for (int round = 0; round < 2; round++) begin
        if (round == 0) begin
          part_members(0, P0_TILES | moved);
          part_members(1, P1_TILES & ~moved);
        end else begin
          part_members(0, P0_TILES);
          part_members(1, P1_TILES);
        end
        commit_watched(PRES_OK, others, cycles);
        $display("tb: move of %0d tiles took %0d cycles (limit %0d)", count, cycles, MOVE_LIMIT);
        if (cycles > MOVE_LIMIT) fail($sformatf("move took %0d cycles", cycles));
        expect_progress('1, 50000, "after the move");
      end
      stop_roles();
      finish_part_test();
    endtask

    static task automatic test_top_bank_change();
      longint unsigned cycles;
      logic [63:0]     banks;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, P2_TILES[t] ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      // P2 shrinks to the lower half of its banks, then takes the upper half
      // back in front of them
      p2_shrink();
      commit_watched(PRES_OK, ~P2_TILES, cycles);
      expect_progress(P2_TILES, 50000, "after the first bank change");
      banks = bank_run(P2_FIRST + QUARTER, QUARTER);
      banks |= bank_run(P2_FIRST, QUARTER) << (4 * QUARTER);
      part_define(2, 1'b1, QUARTER_LOG2 + 1, banks, P2_TILES);
      commit_watched(PRES_OK, ~P2_TILES, cycles);
      expect_progress(P2_TILES, 50000, "after the second bank change");
      stop_roles();
      finish_part_test();
    endtask

    // AMOs of P2 meet the reassignment of half of its banks to P3
    static task automatic test_top_amo_bank_reassign();
      longint unsigned cycles;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, P2_TILES[t] ? MODE_AMO : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");
      for (int round = 0; round < 3; round++) begin
        p2_shrink();
        part_define(3, 1'b1, QUARTER_LOG2, bank_run(P2_FIRST + QUARTER, QUARTER), '0);
        commit_watched(PRES_OK, ~P2_TILES, cycles);
        expect_progress(P2_TILES, 50000, "AMOs after the reassignment");
        part_define(3, 1'b0, 0, '0, '0);
        part_define(2, 1'b1, QUARTER_LOG2 + 1, bank_run(P2_FIRST, 2 * QUARTER), P2_TILES);
        commit_watched(PRES_OK, ~P2_TILES, cycles);
        expect_progress(P2_TILES, 50000, "AMOs after the return");
      end
      stop_roles();
      $display("tb: %0d AMOs checked at the banks", model_ref.n_bank_req);
      finish_part_test();
    endtask

    static task automatic test_top_clock_gate();
      localparam int VICTIM_TILE = N_TILES - 2;
      longint unsigned cycles;
      logic [63:0]     frozen;
      logic [31:0]     data;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      tile_config(VICTIM_TILE, PWR_CLOCK);
      commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h13) fail($sformatf("clock-gated tile STATUS %h, expected 13", data));
      tile_action(VICTIM_TILE, TCTRL_RESUME, AXI_SLVERR, "RESUME of a clock-gated tile");
      frozen = progress(VICTIM_TILE);
      repeat (3000) @(posedge clk);
      if (progress(VICTIM_TILE) != frozen) fail("clock-gated tile makes progress");

      // Wake with action resume: the loop continues where it stopped
      tile_config(VICTIM_TILE, PWR_ON);
      commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
      wait_progress(N_TILES'(1) << VICTIM_TILE, frozen, 50000, "after the wake");
      stop_roles();
      finish_part_test();
    endtask

    // Power-gated tile loses its TCM, so it is started again after power-up
    static task automatic test_top_power_gate();
      localparam int VICTIM_TILE = LAST_TILE;
      longint unsigned cycles;
      logic [31:0]     data;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      tile_config(VICTIM_TILE, PWR_POWER);
      commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
      running[VICTIM_TILE] = 1'b0;
      if (!tile_pwr_req_o[VICTIM_TILE] || !tile_pwr_ack_i[VICTIM_TILE]) begin
        fail("power request or acknowledge low after power gating");
      end
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h27) fail($sformatf("power-gated tile STATUS %h, expected 27", data));
      tile_action(VICTIM_TILE, TCTRL_START, AXI_SLVERR, "START of a power-gated tile");

      tile_config(VICTIM_TILE, PWR_ON);
      commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
      if (tile_pwr_req_o[VICTIM_TILE]) fail("power request still high after power-up");
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("powered-up tile STATUS %h, expected 3", data));
      tile_action(VICTIM_TILE, TCTRL_RESUME, AXI_OKAY, "RESUME after power-up");
      repeat (500) @(posedge clk);
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("RESUME woke a powered-up tile (STATUS %h)", data));

      set_role(VICTIM_TILE, MODE_CHECKED);
      start_roles(N_TILES'(1) << VICTIM_TILE);
      wait_progress(N_TILES'(1) << VICTIM_TILE, 20, 100000, "restart after power-up");
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Instruction cache across configuration changes
    // =========================================================================
    static function automatic logic [63:0] image_mark(logic [39:0] marks, int index);
      return u_dram.peek64(marks + 40'(8 * index));
    endfunction

    // Starts a halted tile at an image, waits for its done mark and checks
    // that every line ran from the expected image. Each line must be refilled
    // exactly once per run, which shows that the lines stayed cached over the
    // passes and that none was kept from before the run. Refills are watched
    // on tile 0 only.
    static task automatic run_image(int tile, logic [63:0] pc, logic [39:0] marks,
                                    logic [63:0] mark, string where);
      longint unsigned start;
      logic [31:0]     line_addr[IMAGE_LINES];
      int unsigned     earlier  [IMAGE_LINES];
      int unsigned     refilled [IMAGE_LINES];
      for (int line = 0; line < IMAGE_LINES; line++) begin
        line_addr[line] = 32'(pc) + 32'(64 * line);
        earlier[line]   = refills_of(line_addr[line]);
      end
      for (int i = 0; i <= IMAGE_DONE; i++) u_dram.poke64(marks + 40'(8 * i), 64'd0);
      start_tile(tile, pc);
      start = cycle;
      while (image_mark(marks, IMAGE_DONE) == 0 && cycle - start < IMAGE_LIMIT) begin
        repeat (16) @(posedge clk);
      end
      for (int line = 0; line < IMAGE_LINES; line++) begin
        refilled[line] = refills_of(line_addr[line]) - earlier[line];
      end
      $display("tb: image %s: marks %h %h %h %h, passes %0d, done %h, refills %0d %0d %0d %0d",
               where, image_mark(marks, 0), image_mark(marks, 1), image_mark(marks, 2),
               image_mark(marks, 3), image_mark(marks, IMAGE_LINES),
               image_mark(marks, IMAGE_DONE), refilled[0], refilled[1], refilled[2],
               refilled[3]);
      if (image_mark(marks, IMAGE_DONE) != mark + IMAGE_LINES) begin
        fail($sformatf("image %s: done mark %h after %0d cycles, expected %h", where,
                       image_mark(marks, IMAGE_DONE), cycle - start, mark + IMAGE_LINES));
      end
      for (int line = 0; line < IMAGE_LINES; line++) begin
        if (image_mark(marks, line) != mark + 64'(line)) begin
          fail($sformatf("image %s: line %0d stored %h, expected %h", where, line,
                         image_mark(marks, line), mark + 64'(line)));
        end
        if (tile == 0 && refilled[line] != 1) begin
          fail($sformatf("image %s: line %h refilled %0d times in the run, expected once", where,
                         line_addr[line], refilled[line]));
        end
      end
      if (image_mark(marks, IMAGE_LINES) != IMAGE_PASSES) begin
        fail($sformatf("image %s: %0d passes, expected %0d", where,
                       image_mark(marks, IMAGE_LINES), IMAGE_PASSES));
      end
    endtask

    // Tile 0 runs P0's image at the start of the shared window until its
    // lines are cached, moves to P1 with action halt and is started at the
    // same address, where P1 holds another image, then moves back. P0 and P1
    // then swap banks. Last, tile 0 runs P0's image in DRAM and P0's DRAM
    // window moves to where P1's image was copied at the same offset.
    static task automatic test_top_move_icache();
      localparam int MOVED  = 0;
      localparam int PLACER = P1_FIRST;
      longint unsigned cycles;
      logic [63:0]     image_a_pc;
      logic [63:0]     image_b_pc;
      logic [39:0]     image_a_axi;
      logic [39:0]     image_b_axi;
      begin_part_test("top_move_icache");
      layout_three();
      for (int t = 0; t < N_TILES; t++) if (t != MOVED && t != PLACER) tile_config(t, PWR_CLOCK);
      commit(PRES_OK, cycles);

      // Each image written through its own partition's window
      set_role(MOVED, MODE_IDLE, IMAGE_A);
      set_role(PLACER, MODE_IDLE, IMAGE_B);
      tile_mask = 64'(tile_bit(MOVED) | tile_bit(PLACER));
      start_tiles();
      wait_tohost();
      for (int t = 0; t < N_TILES; t++) begin
        if (!tile_mask[t]) continue;
        tile_action(t, TCTRL_HALT, AXI_OKAY, "HALT after placing");
        wait_status(t, 32'h3, 4000, "HALTED and QUIESCED after placing");
      end
      run_image(MOVED, IMAGE_PC, IMAGE_MARKS_AXI, MARK_A, "in P0");

      // Into P1, left halted
      part_members(0, P0_TILES & ~tile_bit(MOVED));
      part_members(1, P1_TILES | tile_bit(MOVED));
      tile_config(MOVED, PWR_ON, 1'b1);
      commit(PRES_OK, cycles);
      expect_status(MOVED, 32'h3, "after the move into P1");
      run_image(MOVED, IMAGE_PC, IMAGE_MARKS_AXI, MARK_B, "in P1");

      // Back into P0
      part_members(0, P0_TILES);
      part_members(1, P1_TILES);
      commit(PRES_OK, cycles);
      expect_status(MOVED, 32'h3, "after the move back into P0");
      run_image(MOVED, IMAGE_PC, IMAGE_MARKS_AXI, MARK_A, "back in P0");

      // Bank swap, so P0's window starts in the bank that holds P1's image
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), P0_TILES);
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(0, QUARTER), P1_TILES);
      commit(PRES_OK, cycles);
      expect_status(MOVED, 32'h3, "after the bank swap");
      run_image(MOVED, IMAGE_PC, IMAGE_MARKS_AXI, MARK_B, "in P0 after the bank swap");

      // DRAM window of P0 moved to IMAGE_DRAM_BASE, where P1's image sits at
      // the offset of P0's image in the old window
      image_a_pc  = role_word(MOVED, R_RESULT);
      image_b_pc  = role_word(MOVED, R_COUNT);
      image_a_axi = 40'(image_a_pc - 64'(TILE_ADDR_DRAM));
      image_b_axi = 40'(image_b_pc - 64'(TILE_ADDR_DRAM));
      tile_action(MOVED, TCTRL_HALT, AXI_OKAY, "HALT before the DRAM run");
      wait_status(MOVED, 32'h3, 4000, "HALTED and QUIESCED before the DRAM run");
      run_image(MOVED, image_a_pc, IMAGE_MARKS_AXI, MARK_A, "in P0 from DRAM");
      for (int i = 0; i < IMAGE_WORDS; i++) begin
        u_dram.poke64(IMAGE_DRAM_BASE + image_a_axi + 40'(8 * i),
                      u_dram.peek64(image_b_axi + 40'(8 * i)));
      end
      part_define(0, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), P0_TILES, 1'b1,
                  IMAGE_DRAM_BASE);
      commit(PRES_OK, cycles);
      expect_status(MOVED, 32'h3, "after the DRAM window change");
      run_image(MOVED, image_a_pc, IMAGE_DRAM_BASE + IMAGE_MARKS_AXI, MARK_B,
                "in P0 from DRAM after the window change");

      tile_action(MOVED, TCTRL_HALT, AXI_OKAY, "HALT at the end");
      wait_status(MOVED, 32'h3, 4000, "HALTED and QUIESCED at the end");
      finish_part_test();
    endtask

    // =========================================================================
    // Aborted, refused and failed commits
    // =========================================================================

    // The slow tile keeps DRAM writes open through an AXI stall, so it cannot
    // report quiesced until the stall ends
    static task automatic slow_tile_setup();
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, t == SLOW_TILE ? MODE_DRAM : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");
    endtask

    static task automatic move_slow_tile(bit out);
      part_members(0, P0_TILES | (out ? tile_bit(SLOW_TILE) : '0));
      part_members(1, P1_TILES & ~(out ? tile_bit(SLOW_TILE) : '0));
    endtask

    static task automatic test_top_drain_timeout(bit host_abort);
      longint unsigned cycles;
      logic [31:0]     status;
      slow_tile_setup();
      if (!host_abort) reg_write(REG_DRAIN_TIMEOUT, 32'd200);
      move_slow_tile(1'b1);
      axi_stall_start(3000);
      repeat (50) @(posedge clk);
      if (host_abort) begin
        fork
          commit(PRES_ABORTED, cycles);
          begin
            repeat (300) @(posedge clk);
            reg_write(REG_ABORT, 32'h1);
          end
        join
      end else begin
        commit(PRES_DRAIN_TIMEOUT, cycles);
      end

      // The old table is in force and reads back through SHADOW_LOAD
      shadow_load();
      read_table();
      wait (!axi_stalled);
      expect_progress(N_TILES'(1) << SLOW_TILE, 50000, "slow tile after abort");

      // An ABORT with no sequence running changes nothing
      reg_write(REG_ABORT, 32'h1);
      repeat (50) @(posedge clk);
      read_status(status);
      if (status[6:4] != 3'(host_abort ? PRES_ABORTED : PRES_DRAIN_TIMEOUT) || irq_o) begin
        fail($sformatf("ABORT while idle: PART_STATUS %h, irq_o %0b", status, irq_o));
      end

      // The same move with the default timeout goes through
      reg_write(REG_DRAIN_TIMEOUT, 32'd4096);
      move_slow_tile(1'b1);
      commit(PRES_OK, cycles);
      stop_roles();
      finish_part_test();
    endtask

    // Wake of a power-gated tile with the power acknowledge withheld
    static task automatic test_pwrup_timeout();
      localparam int SLEEPER = P2_FIRST - 1;
      longint unsigned cycles;
      logic [31:0]     status;
      logic [31:0]     data;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        set_role(t, t == SLEEPER ? MODE_IDLE : (P2_TILES[t] ? MODE_FREE : MODE_CHECKED));
      end
      start_roles('1 & ~(N_TILES'(1) << SLEEPER));
      wait_progress('1 & ~(N_TILES'(1) << SLEEPER), 20, 100000, "start");
      tile_config(SLEEPER, PWR_POWER);
      commit(PRES_OK, cycles);

      reg_write(REG_PWR_TIMEOUT, 32'd200);
      u_pwr.set_never_ack(SLEEPER, 1'b1);
      tile_config(SLEEPER, PWR_ON);
      p2_shrink();
      commit(PRES_PWR_TIMEOUT, cycles);
      if (model_ref.quiesced_by_commit() != '0) begin
        fail($sformatf("tiles %h quiesced by a commit that timed out in power-up",
                       model_ref.quiesced_by_commit()));
      end
      if (!tile_pwr_req_o[SLEEPER]) fail("power request not raised again after the timeout");
      reg_read(tile_reg(SLEEPER, TREG_STATUS), data);
      if (data[5:4] != 2'd2) fail($sformatf("tile STATUS %h after power-up timeout", data));
      shadow_load();
      read_table();

      u_pwr.set_never_ack(SLEEPER, 1'b0);
      tile_config(SLEEPER, PWR_ON);
      p2_shrink();
      commit(PRES_OK, cycles);
      read_status(status);
      stop_roles();
      finish_part_test();
    endtask

    // One commit per validation rule, each refused with nothing changed
    static task automatic invalid_commit(string rule);
      longint unsigned cycles;
      $display("tb: invalid table, %s", rule);
      commit(PRES_INVALID, cycles);
      shadow_load();
    endtask

    static task automatic test_top_commit_invalid();
      longint unsigned cycles;
      localparam int GATED_TILE = P2_FIRST - 1;
      begin_part_test("top_reconfig");
      layout_three();
      p2_shrink();
      commit(PRES_OK, cycles);
      for (int t = 0; t < N_TILES; t++) set_role(t, MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");
      shadow_load();

      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER) & ~64'hF, P1_TILES);
      invalid_commit("bank 0 in two partitions");
      part_define(1, 1'b1, 1, {56'd0, 4'(P1_FIRST), 4'(P1_FIRST)}, P1_TILES);
      invalid_commit("first bank of P1 twice in one list");
      part_define(2, 1'b1, NODES_LOG2 + 1, bank_run(P2_FIRST, 2 * QUARTER), P2_TILES);
      invalid_commit("bank_log2 above the node count");
      part_members(2, P2_TILES & ~tile_bit(LAST_TILE));
      part_define(N_PARTS - 1, 1'b0, 0, 64'h0, tile_bit(LAST_TILE));
      invalid_commit("member of an invalid partition");
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), P1_TILES, 1'b1, 40'h1000, 31);
      invalid_commit("DRAM window not aligned");
      part_define(1, 1'b1, QUARTER_LOG2, bank_run(P1_FIRST, QUARTER), P1_TILES, 1'b1, 40'h0, 5);
      invalid_commit("dram_log2 below 6");
      tile_config(GATED_TILE, 3);
      invalid_commit("power state 3");
      tile_config(GATED_TILE, PWR_CLOCK, 1'b0, 1'b1);
      invalid_commit("reset of a tile gated in the shadow table");
      part_members(0, P0_TILES | tile_bit(P1_FIRST));
      invalid_commit("first tile of P1 in two partitions");

      // Reset of a tile gated in the active table
      tile_config(GATED_TILE, PWR_CLOCK);
      set_role(GATED_TILE, MODE_CHECKED);
      commit(PRES_OK, cycles);
      shadow_load();
      tile_config(GATED_TILE, PWR_ON, 1'b0, 1'b1);
      invalid_commit("reset of a tile gated in the active table");

      // The DRAM rule does not apply with dram_en clear
      tile_config(GATED_TILE, PWR_ON);
      part_define(3, 1'b1, 0, 64'(P2_FIRST + QUARTER), '0, 1'b0, 40'h1000, 3);
      commit(PRES_OK, cycles);
      part_define(3, 1'b0, 0, 64'd0, '0);
      commit(PRES_OK, cycles);
      stop_roles();
      finish_part_test();
    endtask

    // COMMIT and shadow writes while a sequence runs
    static task automatic test_top_commit_busy();
      longint unsigned cycles;
      logic [31:0]     status;
      logic [31:0]     irq_status;
      epoch_t          earlier;
      longint unsigned start;
      slow_tile_setup();
      read_status(status);
      earlier = status[15:8];
      move_slow_tile(1'b1);
      axi_stall_start(1500);
      repeat (50) @(posedge clk);
      reg_write(REG_IRQ_STATUS, 32'h3);
      reg_write(REG_COMMIT, 32'h1);
      repeat (200) @(posedge clk);
      read_status(status);
      if (!status[0]) fail($sformatf("PART_STATUS %h not busy during the drain", status));
      reg_write(part_reg(3, PREG_CTRL), 32'h1, AXI_SLVERR);
      reg_write(REG_TILE_CFG, 32'h1, AXI_SLVERR);
      reg_write(REG_DRAIN_TIMEOUT, 32'd10, AXI_SLVERR);
      reg_write(REG_COMMIT, 32'h1);
      reg_write(REG_COMMIT, 32'h1);
      start = cycle;
      do begin
        @(posedge clk);
        read_status(status);
      end while (status[0] && cycle - start < COMMIT_LIMIT);
      reg_read(REG_IRQ_STATUS, irq_status);
      if (status[6:4] != 3'(PRES_BUSY)) fail($sformatf("final result %0d, expected BUSY",
                                                      status[6:4]));
      if (status[15:8] == earlier) fail("running commit did not take effect");
      if (irq_status[1:0] != 2'b11) fail($sformatf("IRQ_STATUS %h, expected done and error",
                                                   irq_status));
      reg_write(REG_IRQ_STATUS, 32'h3);
      shadow_load();
      read_table();
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Resets
    // =========================================================================
    // Tile reset in mid-traffic, and a host access in the first cycle after
    // the reset ends
    static task automatic test_top_tile_reset_traffic();
      localparam int VICTIM_TILE = P2_FIRST + 1;
      longint unsigned cycles;
      logic [31:0]     data;
      logic [1:0]      resp;
      bit              seen;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, t == VICTIM_TILE ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");
      tile_config(VICTIM_TILE, PWR_ON, 1'b0, 1'b1);
      seen = 1'b0;
      fork
        commit_watched(PRES_OK, ~(N_TILES'(1) << VICTIM_TILE), cycles);
        begin
          // Polled on the clock, because the simulator evaluates a wait on a
          // class member before the model exists
          while (!model_ref.tile_in_reset[VICTIM_TILE]) @(posedge clk);
          while (model_ref.tile_in_reset[VICTIM_TILE]) @(posedge clk);
          u_host.read(tile_reg(VICTIM_TILE, TREG_STATUS), data, resp);
          seen = 1'b1;
          if (resp != AXI_OKAY || !data[0]) begin
            fail($sformatf("STATUS read as the tile reset ends: resp %0d data %h", resp, data));
          end
        end
      join
      if (!seen) fail("tile reset never seen");
      running[VICTIM_TILE] = 1'b0;
      reg_read(tile_reg(VICTIM_TILE, TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("tile STATUS %h after its reset, expected 3", data));
      set_role(VICTIM_TILE, MODE_CHECKED);
      start_roles(N_TILES'(1) << VICTIM_TILE);
      wait_progress(N_TILES'(1) << VICTIM_TILE, 20, 100000, "restart after the tile reset");
      stop_roles();
      finish_part_test();
    endtask

    // A clock-gated and a power-gated tile move into P0 while gated, and a
    // later commit wakes both there
    static task automatic test_gated_move();
      localparam int CLOCK_TILE = P1_FIRST;
      localparam int POWER_TILE = LAST_TILE;
      logic [N_TILES-1:0] gated;
      logic [N_TILES-1:0] others;
      longint unsigned    cycles;
      logic [63:0]        frozen;
      logic [31:0]        data;
      int                 bank;
      int                 row;
      jv_ref_pkg::word_t  word;
      jv_ref_pkg::wmask_t known;
      gated  = tile_bit(CLOCK_TILE) | tile_bit(POWER_TILE);
      others = ~gated;
      begin_part_test("top_reconfig");
      layout_three();

      // The clock-gated tile keeps its loop across the move, so its AMO
      // counter cannot be checked in the new bank
      for (int t = 0; t < N_TILES; t++) set_role(t, t == CLOCK_TILE ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      // Gating in their own partitions
      tile_config(CLOCK_TILE, PWR_CLOCK);
      tile_config(POWER_TILE, PWR_POWER);
      commit_watched(PRES_OK, others, cycles);
      running[POWER_TILE] = 1'b0;
      frozen = progress(CLOCK_TILE);

      // Move while gated
      part_members(0, P0_TILES | gated);
      part_members(1, P1_TILES & ~gated);
      part_members(2, P2_TILES & ~gated);
      commit_watched(PRES_OK, others, cycles);
      $display("tb: move of two gated tiles took %0d cycles", cycles);
      read_table();
      reg_read(tile_reg(CLOCK_TILE, TREG_STATUS), data);
      if (data != 32'h13) fail($sformatf("moved clock-gated tile STATUS %h, expected 13", data));
      reg_read(tile_reg(POWER_TILE, TREG_STATUS), data);
      if (data != 32'h27) fail($sformatf("moved power-gated tile STATUS %h, expected 27", data));
      if (!tile_pwr_req_o[POWER_TILE]) fail("power request dropped by the move");
      repeat (2000) @(posedge clk);
      if (progress(CLOCK_TILE) != frozen) fail("moved clock-gated tile makes progress");

      // Wake in P0
      tile_config(CLOCK_TILE, PWR_ON);
      tile_config(POWER_TILE, PWR_ON);
      commit_watched(PRES_OK, others, cycles);
      reg_read(tile_reg(POWER_TILE, TREG_STATUS), data);
      if (data != 32'h3) fail($sformatf("powered-up tile STATUS %h, expected 3", data));
      wait_progress(tile_bit(CLOCK_TILE), frozen + 20, 50000, "clock-gated tile woken in P0");
      set_role(POWER_TILE, MODE_CHECKED);
      start_roles(tile_bit(POWER_TILE));
      wait_progress(tile_bit(POWER_TILE), 20, 100000, "power-gated tile started in P0");

      // Their slots are written in P0's banks
      for (int t = 0; t < N_TILES; t++) begin
        if (!gated[t]) continue;
        shared_location(32'h1000 + 32'(256 * t), bank_run(0, QUARTER), QUARTER_LOG2, bank, row);
        model_ref.smem_read(bank, row, word, known);
        if (known == '0) fail($sformatf("tile %0d wrote nothing to bank %0d row %0d of P0", t,
                                        bank, row));
      end
      stop_roles();
      finish_part_test();
    endtask

    // Array reset while a commit waits in its drain
    static task automatic test_top_reset_mid_commit();
      logic [31:0]     data;
      logic [1:0]      resp;
      longint unsigned cycles;
      slow_tile_setup();
      move_slow_tile(1'b1);
      axi_stall_start(5000);
      repeat (50) @(posedge clk);
      reg_write(REG_COMMIT, 32'h1);
      repeat (300) @(posedge clk);
      reg_read(REG_PART_STATUS, data);
      if (!data[0]) fail("commit not waiting in its drain when the reset lands");

      rst_ni <= 1'b0;
      repeat (6) @(posedge clk);
      axi_stall_stop();
      @(negedge clk);
      rst_ni <= 1'b1;
      @(posedge clk);
      @(posedge clk);

      // First cycle after the reset ends. ACK_WAIT may be set until the
      // reset acknowledges have settled.
      u_host.read(REG_PART_STATUS, data, resp);
      if (resp != AXI_OKAY || (data & ~32'h2) != 32'h0) begin
        fail($sformatf("PART_STATUS after array reset: resp %0d data %h", resp, data));
      end
      repeat (8) @(posedge clk);
      reg_read(REG_PART_STATUS, data);
      if (data != 32'h0) fail($sformatf("PART_STATUS %h 8 cycles after array reset", data));
      reg_read(part_reg(0, PREG_CTRL), data);
      if (data != {11'd0, 5'd31, 7'd0, 1'b1, 1'b0, 3'(NODES_LOG2), 3'd0, 1'b1}) begin
        fail($sformatf("PART_CTRL 0 after reset %h", data));
      end
      reg_read(REG_IRQ_STATUS, data);
      if (data != 0) fail($sformatf("IRQ_STATUS after reset %h", data));
      read_table();

      // The array runs again and commits
      running = '0;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, t == SLOW_TILE ? MODE_FREE : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start after reset");
      move_slow_tile(1'b1);
      commit(PRES_OK, cycles);
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Gate handshake against a late response
    // =========================================================================
    // The tile's DRAM accesses wait in an AXI stall, so the clock gate must
    // wait for their responses
    static task automatic test_top_rsp_during_gate();
      longint unsigned cycles;
      longint unsigned stall_left;
      slow_tile_setup();
      tile_config(SLOW_TILE, PWR_CLOCK);
      axi_stall_start(1200);
      repeat (100) @(posedge clk);
      if (model_ref.outstanding(SLOW_TILE, jv_ref_pkg::PORT_LSU) == 0) begin
        fail("slow tile has no access outstanding when the gate is requested");
      end
      stall_left = 1100;
      commit(PRES_OK, cycles);
      if (cycles < stall_left - 100) begin
        fail($sformatf("gate finished in %0d cycles while a response was held for %0d", cycles,
                       stall_left));
      end
      if (model_ref.outstanding(SLOW_TILE, jv_ref_pkg::PORT_LSU) != 0) begin
        fail("slow tile gated with an access outstanding");
      end
      running[SLOW_TILE] = 1'b1;
      tile_config(SLOW_TILE, PWR_ON);
      commit(PRES_OK, cycles);
      expect_progress(N_TILES'(1) << SLOW_TILE, 50000, "after the wake");
      stop_roles();
      finish_part_test();
    endtask

    // =========================================================================
    // Counterexamples of the protocol model
    // =========================================================================
    // A clock-gated tile keeps quiesce through an aborted bank change of its
    // partition and leaves it only in the commit that wakes it
    static task automatic test_abort_gated();
      localparam int GATED  = P2_FIRST;
      localparam int HOLDER = LAST_TILE;
      longint unsigned cycles;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) set_role(t, t == HOLDER ? MODE_DRAM : MODE_CHECKED);
      start_roles('1);
      wait_progress('1, 20, 100000, "start");

      tile_config(GATED, PWR_CLOCK);
      commit(PRES_OK, cycles);
      if (!model_ref.quiesce_level[GATED]) fail("clock-gated tile without quiesce");
      quiesce_watch = GATED;

      // Bank change of P2 against a held DRAM access, ended by the drain timeout
      reg_write(REG_DRAIN_TIMEOUT, 32'd300);
      p2_shrink();
      axi_stall_start(2000);
      repeat (50) @(posedge clk);
      commit(PRES_DRAIN_TIMEOUT, cycles);
      wait (!axi_stalled);
      repeat (200) @(posedge clk);
      quiesce_watch = -1;
      if (quiesce_drops != 0) begin
        fail($sformatf("quiesce of gated tile %0d low for %0d cycles after the abort", GATED,
                       quiesce_drops));
      end

      // Wake with the old bank set
      reg_write(REG_DRAIN_TIMEOUT, 32'd4096);
      shadow_load();
      tile_config(GATED, PWR_ON);
      commit(PRES_OK, cycles);
      if (model_ref.quiesce_level[GATED]) fail("woken tile still quiesced");
      expect_progress(tile_bit(GATED), 50000, "after the wake");
      stop_roles();
      finish_part_test();
    endtask

    // Resets of the last tile wrap the epoch from 255 to 1 while tile 0 is
    // left out. The move of tile 0 at the wrap must skip the epoch that tile
    // 0 still reports from its last configuration.
    static task automatic test_epoch_wrap();
      localparam int RESET_TILE = LAST_TILE;
      longint unsigned cycles;
      epoch_t          tile0_epoch;
      epoch_t          earlier;
      int              resets;
      begin_part_test("top_reconfig");
      layout_three();
      tile0_epoch = epoch_seen;
      resets      = 0;
      while (next_epoch(epoch_seen) != tile0_epoch && resets < 300) begin
        earlier = epoch_seen;
        tile_config(RESET_TILE, PWR_ON, 1'b0, 1'b1);
        commit(PRES_OK, cycles);
        resets++;
        if (epoch_seen != next_epoch(earlier)) begin
          fail($sformatf("reset commit %0d moves the epoch from %0d to %0d", resets, earlier,
                         epoch_seen));
        end
      end
      $display("tb: %0d tile resets, epoch %0d, tile 0 last configured at epoch %0d", resets,
               epoch_seen, tile0_epoch);
      if (next_epoch(epoch_seen) != tile0_epoch) fail("epoch never came round to tile 0");

      // Move of tile 0 out of P0, with tile 0 awaited
      earlier = epoch_seen;
      part_members(0, P0_TILES & ~tile_bit(0));
      part_members(1, P1_TILES | tile_bit(0));
      commit(PRES_OK, cycles);
      if (epoch_seen != next_epoch(next_epoch(earlier))) begin
        fail($sformatf("move of tile 0 at the wrap gives epoch %0d after %0d, expected %0d",
                       epoch_seen, earlier, next_epoch(next_epoch(earlier))));
      end
      set_role(0, MODE_CHECKED);
      start_roles(tile_bit(0));
      wait_progress(tile_bit(0), 20, 100000, "tile 0 after the move");
      stop_roles();
      finish_part_test();
    endtask

    static function automatic epoch_t next_epoch(epoch_t epoch);
      return (epoch == 8'd255) ? 8'd1 : epoch + 8'd1;
    endfunction

    // =========================================================================
    // Random tables under traffic
    // =========================================================================

    static function automatic table_t random_table(int active_pwr[N_TILES]);
      table_t tbl;
      int     order[N_TILES];
      int     next_bank;
      tbl.parts = 2 + $urandom_range(N_PARTS > 4 ? 2 : N_PARTS - 2);
      foreach (order[i]) order[i] = i;
      order.shuffle();
      next_bank = 0;
      for (int p = 0; p < 8; p++) begin
        tbl.members[p]   = '0;
        tbl.bank_log2[p] = 0;
        tbl.banks[p]     = '0;
      end
      for (int p = 0; p < tbl.parts; p++) begin
        int log2;
        log2 = $urandom_range(2);

        // Leave at least one bank for every later partition
        while (log2 > 0 && next_bank + (1 << log2) + (tbl.parts - 1 - p) > N_TILES) log2--;
        tbl.bank_log2[p] = log2;
        for (int i = 0; i < (1 << log2); i++) tbl.banks[p][4*i+:4] = 4'(order[next_bank+i]);
        next_bank += 1 << log2;
      end
      for (int t = 0; t < N_TILES; t++) begin
        int choice;
        int part;

        // The index is drawn apart, because Verilator evaluates a random
        // index of a bit-select target twice and moves bits between entries
        part = $urandom_range(tbl.parts - 1);
        tbl.members[part][t] = 1'b1;
        choice     = $urandom_range(19);
        tbl.pwr[t] = choice < 16 ? PWR_ON : (choice < 18 ? PWR_CLOCK : PWR_POWER);
        tbl.reset[t] = tbl.pwr[t] == PWR_ON && active_pwr[t] == PWR_ON && $urandom_range(19) == 0;
      end
      return tbl;
    endfunction

    static task automatic write_table(table_t tbl);
      logic [N_TILES-1:0] listed;
      listed = '0;
      for (int p = 0; p < int'(n_partitions(N_TILES)); p++) begin
        if (p < tbl.parts) begin
          $display("tb: table P%0d banks %h (log2 %0d) members %h", p, tbl.banks[p],
                   tbl.bank_log2[p], tbl.members[p]);
          for (int i = 0; i < (1 << tbl.bank_log2[p]); i++) begin
            if (listed[tbl.banks[p][4*i+:4]]) begin
              fail($sformatf("random table lists bank %0d twice", tbl.banks[p][4*i+:4]));
            end
            listed[tbl.banks[p][4*i+:4]] = 1'b1;
          end
        end
        part_define(p, p < tbl.parts, tbl.bank_log2[p], tbl.banks[p], tbl.members[p]);
      end
      for (int t = 0; t < N_TILES; t++) tile_config(t, tbl.pwr[t], 1'b0, tbl.reset[t]);
    endtask

    // One rule broken on top of a valid table
    static task automatic break_table(table_t tbl);
      int rule;
      rule = $urandom_range(5);

      // A P1 holding every tile leaves no tile to add twice
      if (rule == 5 && tbl.members[1] == '1) rule = 4;
      case (rule)
        0: part_define(1, 1'b1, tbl.bank_log2[1], {tbl.banks[1][63:4], tbl.banks[0][3:0]},
                       tbl.members[1]);
        1: part_define(0, 1'b1, NODES_LOG2 + 1, tbl.banks[0], tbl.members[0]);
        2: part_define(N_PARTS - 1, 1'b0, 0, '0, N_TILES'(1) << $urandom_range(N_TILES - 1));
        3: part_define(0, 1'b1, tbl.bank_log2[0], tbl.banks[0], tbl.members[0], 1'b1, 40'h40, 31);
        4: tile_config($urandom_range(N_TILES - 1), 3);
        default: begin
          int outside;
          outside = 0;
          while (tbl.members[1][outside] && outside < N_TILES - 1) outside++;
          part_define(1, 1'b1, tbl.bank_log2[1], tbl.banks[1],
                      tbl.members[1] | (N_TILES'(1) << outside));
        end
      endcase
    endtask

    static task automatic test_top_reconfig_random();
      localparam int COMMITS = 12;
      longint unsigned cycles;
      int              active_pwr[N_TILES];
      table_t          tbl;
      begin_part_test("top_reconfig");
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        active_pwr[t] = PWR_ON;
        set_role(t, MODE_FREE);
      end
      start_roles('1);
      wait_progress('1, 10, 100000, "start");
      for (int i = 0; i < COMMITS; i++) begin
        bit broken;
        repeat (500 + $urandom_range(1500)) @(posedge clk);
        tbl = random_table(active_pwr);
        write_table(tbl);
        broken = $urandom_range(9) < 3;
        if (broken) begin
          break_table(tbl);
          commit(PRES_INVALID, cycles);
          continue;
        end
        commit(PRES_OK, cycles);

        // Reset and powered-up tiles come back halted and are started again
        for (int t = 0; t < N_TILES; t++) begin
          if (tbl.reset[t] || (active_pwr[t] == PWR_POWER && tbl.pwr[t] == PWR_ON)) begin
            set_role(t, MODE_FREE);
            start_roles(N_TILES'(1) << t);
          end else if (tbl.pwr[t] == PWR_POWER) begin
            running[t] = 1'b0;
          end
          active_pwr[t] = tbl.pwr[t];
        end
      end

      // Back to the layout with every tile on, then every tile stops. The
      // partitions above P2 are cleared first, because layout_three leaves
      // them as the last random table wrote them.
      for (int p = 3; p < int'(N_PARTS); p++) part_define(p, 1'b0, 0, '0, '0);
      layout_three();
      for (int t = 0; t < N_TILES; t++) begin
        if (active_pwr[t] == PWR_POWER) begin
          set_role(t, MODE_FREE);
          start_roles(N_TILES'(1) << t);
        end
      end
      stop_roles();
      finish_part_test();
    endtask
