// ============================================================================
// tb_mesh.sv : Mesh testbench at 4x4 and 2x2
// ============================================================================

module tb_mesh;

  import tb_mesh_pkg::*;

  logic   clk;
  logic   clk_4x4;
  logic   clk_2x2;
  logic   clk_depth6;
  logic   clk_depth8;
  bit     run_4x4;
  bit     run_2x2;
  bit     run_depth6;
  bit     run_depth8;
  logic   rst_n;
  logic   start_4x4;
  logic   start_2x2;
  logic   start_depth6;
  logic   start_depth8;
  bit     done_4x4;
  bit     done_2x2;
  bit     done_depth6;
  bit     done_depth8;
  longint watchdog_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Only the mesh under test is clocked. The other one stays idle and costs
  // no simulation time.
  assign clk_4x4    = clk && run_4x4;
  assign clk_2x2    = clk && run_2x2;
  assign clk_depth6 = clk && run_depth6;
  assign clk_depth8 = clk && run_depth8;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  tb_mesh_array #(
      .COLS(4),
      .ROWS(4)
  ) u_mesh_4x4 (
      .clk_i  (clk_4x4),
      .rst_ni (rst_n),
      .start_i(start_4x4),
      .done_o (done_4x4)
  );

  tb_mesh_array #(
      .COLS(2),
      .ROWS(2)
  ) u_mesh_2x2 (
      .clk_i  (clk_2x2),
      .rst_ni (rst_n),
      .start_i(start_2x2),
      .done_o (done_2x2)
  );

  // Response routers with deeper VC buffers, for the saturation sweep
  tb_mesh_array #(
      .COLS     (4),
      .ROWS     (4),
      .RSP_DEPTH(6)
  ) u_mesh_depth6 (
      .clk_i  (clk_depth6),
      .rst_ni (rst_n),
      .start_i(start_depth6),
      .done_o (done_depth6)
  );

  tb_mesh_array #(
      .COLS     (4),
      .ROWS     (4),
      .RSP_DEPTH(8)
  ) u_mesh_depth8 (
      .clk_i  (clk_depth8),
      .rst_ni (rst_n),
      .start_i(start_depth8),
      .done_o (done_depth8)
  );

  initial begin
    string test;
    int    seed;
    int    size;
    int    depth;
    if (!$value$plusargs("test=%s", test)) test = "mesh_pairs_4x4";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mesh=%d", size)) size = 4;
    if (!$value$plusargs("rsp_depth=%d", depth)) depth = jv_router_pkg::RSP_DEPTH;
    if (size != 4 && size != 2) $fatal(1, "+mesh must be 4 or 2");
    if (depth != jv_router_pkg::RSP_DEPTH && (size != 4 || (depth != 6 && depth != 8))) begin
      $fatal(1, "+rsp_depth must be %0d, or 6 or 8 at 4x4", jv_router_pkg::RSP_DEPTH);
    end
    run_4x4    = (size == 4) && (depth == jv_router_pkg::RSP_DEPTH);
    run_2x2    = (size == 2);
    run_depth6 = (depth == 6);
    run_depth8 = (depth == 8);
    $display("tb_mesh: test %s seed %0d mesh %0dx%0d response VC depth %0d", test, seed, size,
             size, depth);
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_mesh.vcd");
      $dumpvars(0, tb_mesh);
    end
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 200000;
    active_cols    = size;
    start_4x4      = 1'b0;
    start_2x2      = 1'b0;
    start_depth6   = 1'b0;
    start_depth8   = 1'b0;
    rst_n          = 1'b0;
    cycle          = 0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (run_depth6) begin
      start_depth6 = 1'b1;
      wait (done_depth6);
    end else if (run_depth8) begin
      start_depth8 = 1'b1;
      wait (done_depth8);
    end else if (size == 4) begin
      start_4x4 = 1'b1;
      wait (done_4x4);
    end else begin
      start_2x2 = 1'b1;
      wait (done_2x2);
    end
    $display("finished after %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
