// ============================================================================
// jv_rf_1r1w.sv : One-read one-write register file wrapper
// ============================================================================

module jv_rf_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = $clog2(WORDS)
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i
);

`ifdef JV_ASAP7
  // ASAP7 fakeregfile macros. The write mask is tied to write every bit.
  if (WORDS == 64 && WIDTH == 64) begin : g_macro_64x64
    fakeregfile_64x64 u_macro (
        .rdata_out(rd_data_o),
        .raddr_in (rd_addr_i),
        .ren_in   (rd_en_i),
        .rclk     (clk_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in ({WIDTH{1'b1}}),
        .wen_in   (wr_en_i),
        .wclk     (clk_i)
    );
  end else begin : g_no_macro
    $error("jv_rf_1r1w: %0dx%0d has no ASAP7 macro", WORDS, WIDTH);
  end
`else
  // Simulation and elaboration model: one-cycle read, output held between
  // reads. A read of the word written in the same cycle returns the old word.
  logic [WIDTH-1:0] mem_q [WORDS];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      rd_data_o <= mem_q[rd_addr_i];
    end
  end
`endif

endmodule
