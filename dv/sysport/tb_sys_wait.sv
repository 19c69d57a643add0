// ============================================================================
// tb_sys_wait.sv : Unit testbench for the system port wait buffer
// ============================================================================

module tb_sys_wait;

  import jv_pkg::*;
  import jv_sys_pkg::*;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned FULL_HOLD = 40;
  localparam logic [LINE_W-1:0] CLAIM_FIRST = LINE_W'('h100);
  localparam logic [LINE_W-1:0] CLAIM_LAST = LINE_W'('h10F);
  localparam logic [LINE_W-1:0] FREE_LINE = LINE_W'('h200);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                                      pkt_valid;
  logic                                      pkt_ready;
  pkt_t                                      pkt;
  logic      [ N_RD_SLOTS-1:0]               rd_done;
  logic      [ N_RD_SLOTS-1:0]               rd_err;
  rsp_info_t [ N_RD_SLOTS-1:0]               rd_info;
  logic      [ N_RD_SLOTS-1:0][2*BEAT_W-1:0] rd_data;
  logic      [ N_RD_SLOTS-1:0]               rd_release;
  logic      [ N_WR_SLOTS-1:0]               wr_done;
  logic      [ N_WR_SLOTS-1:0]               wr_err;
  rsp_info_t [ N_WR_SLOTS-1:0]               wr_info;
  logic      [ N_WR_SLOTS-1:0]               wr_release;
  logic                                      ex_done;
  rsp_info_t                                 ex_info;
  logic                                      ex_release;
  logic      [ N_RD_SLOTS-1:0]               tbl_rd_out;
  logic      [ N_RD_SLOTS-1:0][  LINE_W-1:0] tbl_rd_line;
  logic      [ N_WR_SLOTS-1:0]               tbl_wr_out;
  logic      [ N_WR_SLOTS-1:0][  LINE_W-1:0] tbl_wr_line;
  logic      [OUT_COUNT_W-1:0]               tbl_count;
  logic      [N_DMA_SLOTS-1:0]               slot_rd_claim;
  logic      [N_DMA_SLOTS-1:0]               slot_wr_claim;
  span_t     [N_DMA_SLOTS-1:0]               slot_span;
  logic      [      N_DMA-1:0]               chan_claim;
  logic      [      N_DMA-1:0]               chan_to_dram;
  logic      [      N_DMA-1:0][  LINE_W-1:0] chan_first;
  logic      [      N_DMA-1:0][  LINE_W-1:0] chan_last;

  logic                                      awvalid;
  logic                                      awready;
  logic      [   AXI_ID_W-1:0]               awid;
  logic      [     AXI_AW-1:0]               awaddr;
  logic      [            7:0]               awlen;
  logic                                      wvalid;
  logic                                      wready;
  logic      [     AXI_DW-1:0]               wdata;
  logic      [   AXI_DW/8-1:0]               wstrb;
  logic                                      wlast;
  logic                                      bvalid;
  logic                                      bready;
  logic      [   AXI_ID_W-1:0]               bid;
  logic                                      arvalid;
  logic                                      arready;
  logic      [   AXI_ID_W-1:0]               arid;
  logic      [     AXI_AW-1:0]               araddr;
  logic      [            7:0]               arlen;
  logic                                      rvalid;
  logic                                      rready;
  logic      [   AXI_ID_W-1:0]               rid;
  logic      [     AXI_DW-1:0]               rdata;
  logic                                      rlast;

  /* verilator lint_off UNUSEDSIGNAL */
  logic      [            2:0]               unused_size;
  logic      [            1:0]               unused_burst;
  logic      [            3:0]               unused_cache;
  logic      [            2:0]               unused_prot;
  logic      [            2:0]               unused_arsize;
  logic      [            1:0]               unused_arburst;
  logic      [            3:0]               unused_arcache;
  logic      [            2:0]               unused_arprot;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_sys_dram u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .pkt_valid_i   (pkt_valid),
      .pkt_ready_o   (pkt_ready),
      .pkt_i         (pkt),
      .rd_done_o     (rd_done),
      .rd_err_o      (rd_err),
      .rd_info_o     (rd_info),
      .rd_data_o     (rd_data),
      .rd_release_i  (rd_release),
      .wr_done_o     (wr_done),
      .wr_err_o      (wr_err),
      .wr_info_o     (wr_info),
      .wr_release_i  (wr_release),
      .ex_done_o     (ex_done),
      .ex_info_o     (ex_info),
      .ex_release_i  (ex_release),
      .tbl_rd_out_o  (tbl_rd_out),
      .tbl_rd_line_o (tbl_rd_line),
      .tbl_wr_out_o  (tbl_wr_out),
      .tbl_wr_line_o (tbl_wr_line),
      .tbl_count_o   (tbl_count),
      .dma_rd_claim_i(slot_rd_claim),
      .dma_wr_claim_i(slot_wr_claim),
      .dma_span_i    (slot_span),
      .chan_claim_i  (chan_claim),
      .chan_to_dram_i(chan_to_dram),
      .chan_first_i  (chan_first),
      .chan_last_i   (chan_last),
      .issue_ok_i    (1'b1),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (unused_size),
      .m_axi_awburst (unused_burst),
      .m_axi_awcache (unused_cache),
      .m_axi_awprot  (unused_prot),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .m_axi_bid     (bid),
      .m_axi_bresp   (2'b00),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (unused_arsize),
      .m_axi_arburst (unused_arburst),
      .m_axi_arcache (unused_arcache),
      .m_axi_arprot  (unused_arprot),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .m_axi_rid     (rid),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (rlast)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  typedef logic [2*BEAT_W-1:0] line_data_t;

  // A request as sent, with the line image a read must return
  typedef struct {
    bit                write;
    logic [LINE_W-1:0] line;
    line_data_t        image;
    longint unsigned   sent;
  } pending_t;

  int unsigned     errors;
  longint unsigned cycle;
  pkt_t            send_q           [$];
  pending_t        pending          [int];
  line_data_t      model            [logic [LINE_W-1:0]];
  line_data_t      dram             [logic [LINE_W-1:0]];
  int unsigned     n_sent;
  int unsigned     n_answered;
  int unsigned     max_wait_entries;
  int unsigned     next_key;
  bit              hold_b;
  int unsigned     r_delay;

  function automatic void error(string msg);
    errors++;
    $error("tb_sys_wait: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int key_of(rsp_info_t info);
    return int'({info.dst.node, info.tag});
  endfunction

  // Full 64-byte read or write of one line, tagged with a free key
  task automatic send(bit write, logic [LINE_W-1:0] line);
    pkt_t     p;
    pending_t entry;
    int       key;
    while (pending.num() >= (1 << (NODE_W + TAG_W)) - 1) @(posedge clk);
    do begin
      key      = int'(next_key);
      next_key = (next_key + 1) % (1 << (NODE_W + TAG_W));
    end while (pending.exists(
        key
    ));
    p                             = '0;
    p.head.op                     = write ? OP_WRITE : OP_READ;
    p.head.size                   = SZ_64;
    p.head.addr                   = {line, 6'd0};
    {p.head.src.node, p.head.tag} = (NODE_W + TAG_W)'(key);
    p.head.src.ep                 = EP_TILE;
    for (int f = 0; f < PKT_DATA; f++) begin
      p.data[f] = {$urandom(), $urandom(), $urandom(), $urandom()};
      p.mask[f] = write ? '1 : '0;
    end
    if (!model.exists(line)) model[line] = '0;
    if (write) model[line] = {p.data[3], p.data[2], p.data[1], p.data[0]};
    entry.write  = write;
    entry.line   = line;
    entry.image  = model[line];
    entry.sent   = 0;
    pending[key] = entry;
    send_q.push_back(p);
  endtask

  // ==========================================================================
  // Request driver
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      pkt_valid <= 1'b0;
    end else begin
      if (pkt_valid && pkt_ready) begin
        pending[int'({pkt.head.src.node, pkt.head.tag})].sent = cycle;
        n_sent++;
      end
      if (!pkt_valid || pkt_ready) begin
        if (send_q.size() != 0) begin
          pkt       <= send_q.pop_front();
          pkt_valid <= 1'b1;
        end else begin
          pkt_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // AXI4 subordinate
  // ==========================================================================
  // Reads are answered in issue order after r_delay cycles, and B responses
  // wait while hold_b is set. Data is read at AR and written at W.
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [LINE_W-1:0]   line;
    int unsigned         beats;
    longint unsigned     due;
  } rd_job_t;

  rd_job_t                    rd_jobs [$];
  logic        [AXI_ID_W-1:0] aw_ids  [$];
  logic        [  LINE_W-1:0] aw_lines[$];
  logic        [AXI_ID_W-1:0] b_ids   [$];
  line_data_t                 r_image [$];
  int unsigned                w_beat;
  int unsigned                r_beat;

  assign arready = rst_n;
  assign awready = rst_n;
  assign wready  = rst_n;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      w_beat = 0;
      r_beat = 0;
    end else begin
      if (arvalid && arready) begin
        rd_job_t job;
        job.id    = arid;
        job.line  = araddr[AXI_AW-1:WORD_OFS_W];
        job.beats = int'(arlen) + 1;
        job.due   = cycle + r_delay;
        if (!dram.exists(job.line)) dram[job.line] = '0;
        r_image.push_back(dram[job.line]);
        rd_jobs.push_back(job);
      end
      if (awvalid && awready) begin
        aw_ids.push_back(awid);
        aw_lines.push_back(awaddr[AXI_AW-1:WORD_OFS_W]);
      end
      if (wvalid && wready) begin
        logic       [LINE_W-1:0] line;
        line_data_t              image;
        line = aw_lines[0];
        if (!dram.exists(line)) dram[line] = '0;
        image = dram[line];
        for (int b = 0; b < BEAT_STRB; b++) begin
          if (wstrb[b]) image[w_beat*BEAT_W+b*8+:8] = wdata[b*8+:8];
        end
        dram[line] = image;
        w_beat++;
        if (wlast) begin
          b_ids.push_back(aw_ids.pop_front());
          void'(aw_lines.pop_front());
          w_beat = 0;
        end
      end

      // R
      if (rvalid && rready) begin
        if (rlast) begin
          void'(rd_jobs.pop_front());
          void'(r_image.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (rd_jobs.size() != 0 && rd_jobs[0].due <= cycle) begin
        rvalid <= 1'b1;
        rid    <= rd_jobs[0].id;
        rdata  <= r_image[0][r_beat*BEAT_W+:BEAT_W];
        rlast  <= (r_beat == rd_jobs[0].beats - 1);
      end else begin
        rvalid <= 1'b0;
      end

      // B
      if (bvalid && bready) void'(b_ids.pop_front());
      if (!hold_b && b_ids.size() != 0) begin
        bvalid <= 1'b1;
        bid    <= b_ids[0];
      end else begin
        bvalid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Response side
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_release <= '0;
      wr_release <= '0;
      ex_release <= 1'b0;
    end else begin
      for (int i = 0; i < N_RD_SLOTS; i++) begin
        rd_release[i] <= 1'b0;
        if (rd_done[i] && !rd_release[i]) begin
          answer(rd_info[i], 1'b0, rd_data[i], rd_err[i]);
          rd_release[i] <= 1'b1;
        end
      end
      for (int i = 0; i < N_WR_SLOTS; i++) begin
        wr_release[i] <= 1'b0;
        if (wr_done[i] && !wr_release[i]) begin
          answer(wr_info[i], 1'b1, '0, wr_err[i]);
          wr_release[i] <= 1'b1;
        end
      end
      ex_release <= 1'b0;
      if (ex_done && !ex_release) begin
        error("unexpected refused request");
        ex_release <= 1'b1;
      end
    end
  end

  function automatic void answer(rsp_info_t info, bit write, line_data_t data, logic err);
    int key;
    key = key_of(info);
    if (!pending.exists(key)) begin
      error($sformatf("answer for unknown key %0d", key));
      return;
    end
    if (pending[key].write != write) error($sformatf("key %0d answered as the wrong kind", key));
    if (err) error($sformatf("key %0d answered with an error", key));
    if (!write && data != pending[key].image) begin
      error($sformatf(
            "read of line %h (key %0d) returned data out of arrival order", pending[key].line, key
            ));
    end
    pending.delete(key);
    n_answered++;
  endfunction

  // ==========================================================================
  // Order checks at issue
  // ==========================================================================
  // No tile request may issue onto a line that a channel claims against it
  always @(posedge clk) begin
    if (rst_n && (u_dut.issue_rd || u_dut.issue_wr)) begin
      for (int c = 0; c < N_DMA; c++) begin
        if (chan_claim[c] && chan_first[c] <= u_dut.line && u_dut.line <= chan_last[c]
            && (chan_to_dram[c] || u_dut.issue_wr)) begin
          error($sformatf("line %h issued against the claim of channel %0d", u_dut.line, c));
        end
      end
      for (int b = 0; b < N_DMA_SLOTS; b++) begin
        if ((slot_wr_claim[b] || (slot_rd_claim[b] && u_dut.issue_wr))
            && slot_span[b].page == u_dut.line[LINE_W-1:6]
            && slot_span[b].first <= u_dut.line[5:0] && u_dut.line[5:0] <= slot_span[b].last) begin
          error($sformatf("line %h issued against the claim of burst slot %0d", u_dut.line, b));
        end
      end
    end
    if (rst_n) begin
      int unsigned used;
      used = $countones(u_dut.u_wait.valid_q);
      if (used > max_wait_entries) max_wait_entries = used;
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string what);
    longint unsigned start;
    start = cycle;
    while ((pending.num() != 0 || send_q.size() != 0 || pkt_valid) && cycle - start < 20000) begin
      @(posedge clk);
    end
    if (pending.num() != 0)
      error($sformatf("%0d requests unanswered after %s", pending.num(), what));
  endtask

  task automatic set_claim(int c, bit on, bit to_dram, logic [LINE_W-1:0] first,
                           logic [LINE_W-1:0] last);
    @(negedge clk);
    chan_claim[c]   = on;
    chan_to_dram[c] = to_dram;
    chan_first[c]   = first;
    chan_last[c]    = last;
  endtask

  // Four waiting requests fill the buffer, a fifth stops the input, and a
  // request to a free line passes the waiting ones before the buffer is full
  task automatic run_full();
    int unsigned passed_at;
    int unsigned free_key;
    set_claim(0, 1'b1, 1'b1, CLAIM_FIRST, CLAIM_LAST);
    wait_cycles(2);

    send(1'b1, CLAIM_FIRST);
    send(1'b0, CLAIM_FIRST);
    wait_cycles(6);
    if ($countones(u_dut.u_wait.valid_q) != 2) error("two claimed requests are not waiting");

    // A free line goes past
    free_key = next_key;
    send(1'b0, FREE_LINE);
    passed_at = 0;
    for (int i = 0; i < 30 && passed_at == 0; i++) begin
      @(posedge clk);
      if (!pending.exists(int'(free_key))) passed_at = i + 1;
    end
    if (passed_at == 0) error("a request to a free line did not pass the waiting ones");

    send(1'b1, CLAIM_FIRST + 1);
    send(1'b0, CLAIM_FIRST + 2);
    send(1'b0, CLAIM_FIRST + 3);
    send(1'b0, FREE_LINE + 1);
    wait_cycles(8);
    if (!u_dut.u_wait.full_o) error("wait buffer not full with four claimed requests");
    if (!pkt_valid || pkt.head.addr[AXI_AW-1:WORD_OFS_W] != CLAIM_FIRST + 3) begin
      error("the fifth claimed request is not held at the input");
    end
    for (int i = 0; i < int'(FULL_HOLD); i++) begin
      @(posedge clk);
      if (pkt_ready) error("input taken while the wait buffer is full");
      if (arvalid || awvalid) error("AXI request while every request must wait");
    end

    // Release: the waiting requests leave in line order and the input moves
    set_claim(0, 1'b0, 1'b1, CLAIM_FIRST, CLAIM_LAST);
    drain("the claim ended");
  endtask

  // A read behind an outstanding write of its line waits aside while the
  // B response is held, and a later read of another line goes past it
  task automatic run_table();
    int unsigned other_key;
    hold_b = 1'b1;
    send(1'b1, FREE_LINE + 8);
    wait_cycles(6);
    send(1'b0, FREE_LINE + 8);
    send(1'b1, FREE_LINE + 8);
    other_key = next_key;
    send(1'b0, FREE_LINE + 9);
    wait_cycles(30);
    if (pending.exists(int'(other_key))) error("a read of another line waited behind a write");
    if ($countones(u_dut.u_wait.valid_q) != 2) error("same-line requests are not waiting aside");
    hold_b = 1'b0;
    drain("the B response");
  endtask

  // A channel hands its first lines to a burst slot, whose claim takes over
  // in the same cycle, as the DMA engine does
  task automatic hand_to_slot(int c, int b);
    int unsigned count;
    @(negedge clk);
    count = $urandom_range(1, 4);
    if (chan_last[c] - chan_first[c] + 1 < LINE_W'(count)) begin
      count = int'(chan_last[c] - chan_first[c]) + 1;
    end
    slot_span[b].page  = chan_first[c][LINE_W-1:6];
    slot_span[b].first = chan_first[c][5:0];
    slot_span[b].last  = chan_first[c][5:0] + 6'(count - 1);
    slot_wr_claim[b]   = chan_to_dram[c];
    slot_rd_claim[b]   = !chan_to_dram[c];
    if (chan_first[c] + LINE_W'(count) > chan_last[c]) chan_claim[c] = 1'b0;
    else chan_first[c] = chan_first[c] + LINE_W'(count);
  endtask

  // Random requests on a few lines, claims rising and falling on their own
  // schedule, random read delays and held B responses
  task automatic run_random(int unsigned count);
    bit done;
    done = 1'b0;
    fork
      while (!done) begin
        int c;
        wait_cycles($urandom_range(1, 60));
        c = $urandom_range(N_DMA - 1);
        if (slot_rd_claim[c] || slot_wr_claim[c]) begin
          @(negedge clk);
          slot_rd_claim[c] = 1'b0;
          slot_wr_claim[c] = 1'b0;
        end else if (chan_claim[c] && $urandom_range(2) != 0) begin
          hand_to_slot(c, c);
        end else if (chan_claim[c]) begin
          set_claim(c, 1'b0, 1'b0, '0, '0);
        end else begin
          logic [LINE_W-1:0] first;
          first = CLAIM_FIRST + LINE_W'($urandom_range(11));
          set_claim(c, 1'b1, 1'($urandom_range(1)), first, first + LINE_W'($urandom_range(3)));
        end
        if ($urandom_range(7) == 0) hold_b = !hold_b;
        r_delay = $urandom_range(1, 12);
      end
      begin
        for (int unsigned i = 0; i < count; i++) begin
          send($urandom_range(1), CLAIM_FIRST + LINE_W'($urandom_range(15)));
          if ($urandom_range(3) == 0) wait_cycles($urandom_range(4));
          while (send_q.size() > 4) @(posedge clk);
        end
        done = 1'b1;
      end
    join
    for (int c = 0; c < N_DMA; c++) set_claim(c, 1'b0, 1'b0, '0, '0);
    slot_rd_claim = '0;
    slot_wr_claim = '0;
    hold_b        = 1'b0;
    drain("the random phase");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "sysport_wait_full";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors           = 0;
    cycle            = 0;
    n_sent           = 0;
    n_answered       = 0;
    next_key         = 0;
    max_wait_entries = 0;
    hold_b           = 1'b0;
    r_delay          = 4;
    chan_claim       = '0;
    chan_to_dram     = '0;
    chan_first       = '0;
    chan_last        = '0;
    slot_rd_claim    = '0;
    slot_wr_claim    = '0;
    slot_span        = '0;

    rst_n            = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      begin
        case (test)
          "sysport_wait_full": begin
            run_full();
            run_table();
          end
          "sysport_wait_random": run_random(3000);
          default: $fatal(1, "unknown test %s", test);
        endcase
      end
      begin
        wait_cycles(WATCHDOG);
        $fatal(1, "watchdog after %0d cycles: %0d sent, %0d pending, entries %b, claims %b",
               WATCHDOG, n_sent, pending.num(), u_dut.u_wait.valid_q, chan_claim);
      end
    join_any

    if (test == "sysport_wait_full" && max_wait_entries != N_WAIT) begin
      error($sformatf("the wait buffer never filled: at most %0d entries", max_wait_entries));
    end
    $display("%s: %0d requests, %0d answered, %0d cycles, at most %0d waiting", test, n_sent,
             n_answered, cycle, max_wait_entries);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
