// ============================================================================
// tb_axi_stall.sv : AXI READY stall window and requester gap monitor
// ============================================================================

module tb_axi_stall #(
    parameter int unsigned N_TILES = 16
) (
    input logic clk,
    input logic rst_ni
);

  // Words a program leaves for the log, four per hart
  localparam logic [39:0] RESULT_AXI = 40'h0_0FFF_E800;

  // ==========================================================================
  // Settings
  // ==========================================================================
  int unsigned            stall_after;
  int unsigned            stall_cycles;
  logic            [63:0] watch_mask;
  bit                     enabled;

  int unsigned            aw_count;
  bit                     stalling;
  bit                     stall_done;
  bit                     start_pending;
  longint unsigned        cycle;
  longint unsigned        stall_start;
  longint unsigned        stall_end;

  initial begin
    string spec;
    enabled = $value$plusargs("axi_stall=%s", spec);
    if (enabled && $sscanf(spec, "%d:%d", stall_after, stall_cycles) != 2) begin
      $fatal(1, "tb_axi_stall: bad +axi_stall=%s, expected <writes>:<cycles>", spec);
    end
    if (!$value$plusargs("axi_stall_watch=%h", watch_mask)) watch_mask = '0;
    aw_count      = 0;
    stalling      = 1'b0;
    stall_done    = 1'b0;
    start_pending = 1'b0;
    cycle         = 0;
    stall_start   = 0;
    stall_end     = 0;
    if (enabled) begin
      $display("tb_axi_stall: READY low for %0d cycles after %0d write addresses", stall_cycles,
               stall_after);
    end
  end

  // ==========================================================================
  // Stall window
  // ==========================================================================
  // The model's own READY variables are forced, so the model and the array
  // see the same handshakes. Forcing and releasing happen at the falling
  // edge to stay clear of the model's sampling at the rising edge. B and R
  // keep running.
  always @(posedge clk) begin
    cycle++;
    if (enabled && rst_ni && !stalling && !stall_done && u_dram.awvalid && u_dram.awready) begin
      aw_count++;
      if (aw_count == stall_after) start_pending = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (start_pending) begin
      force u_dram.awready = 1'b0;
      force u_dram.wready = 1'b0;
      force u_dram.arready = 1'b0;
      start_pending = 1'b0;
      stalling      = 1'b1;
      stall_start   = cycle;
      $display("tb_axi_stall: stall starts at cycle %0d", cycle);
    end else if (stalling && cycle - stall_start >= longint'(stall_cycles)) begin
      release u_dram.awready;
      release u_dram.wready;
      release u_dram.arready;
      stalling   = 1'b0;
      stall_done = 1'b1;
      stall_end  = cycle;
      $display("tb_axi_stall: stall ends at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // Longest gap between responses at each watched tile's scalar port
  // ==========================================================================
  longint unsigned last_rsp [N_TILES];
  longint unsigned gap_all  [N_TILES];
  longint unsigned gap_stall[N_TILES];
  int unsigned     rsp_stall[N_TILES];

  for (genvar n = 0; n < N_TILES; n++) begin : g_watch
    always @(posedge clk) begin
      if (!rst_ni) begin
        last_rsp[n]  = 0;
        gap_all[n]   = 0;
        gap_stall[n] = 0;
        rsp_stall[n] = 0;
      end else if (watch_mask[n] && dut.g_node[n].u_node.u_tile.lsu_mem.rsp_valid
                   && dut.g_node[n].u_node.u_tile.lsu_mem.rsp_ready
                   && dut.g_node[n].u_node.u_tile.lsu_mem.rsp_last) begin
        if (last_rsp[n] != 0) begin
          if (cycle - last_rsp[n] > gap_all[n]) gap_all[n] = cycle - last_rsp[n];
          if (stalling && cycle - last_rsp[n] > gap_stall[n]) gap_stall[n] = cycle - last_rsp[n];
        end
        if (stalling) rsp_stall[n]++;
        last_rsp[n] = cycle;
      end
    end
  end

  final begin
    if (enabled) begin
      if (!stall_done) begin
        $display("tb_axi_stall: ERROR stall requested but not completed (%0d write addresses)",
                 aw_count);
      end else begin
        $display("tb_axi_stall: stall held from cycle %0d to %0d", stall_start, stall_end);
      end
      for (int n = 0; n < N_TILES; n++) begin
        if (u_dram.peek64(RESULT_AXI + 40'(32 * n)) != 0) begin
          $display("tb_axi_stall: hart %0d result words %0d %0d", n, u_dram.peek64(
                   RESULT_AXI + 40'(32 * n)), u_dram.peek64(RESULT_AXI + 40'(32 * n + 8)));
        end
        if (watch_mask[n]) begin
          $display(
              "tb_axi_stall: tile %0d %0d responses in the stall, longest gap %0d, %0d overall", n,
              rsp_stall[n], gap_stall[n], gap_all[n]);
        end
      end
    end
  end

endmodule

bind tb_array tb_axi_stall #(
    .N_TILES(N_TILES)
) u_axi_stall (
    .clk   (clk),
    .rst_ni(rst_eff)
);
