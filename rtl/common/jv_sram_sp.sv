// ============================================================================
// jv_sram_sp.sv : Single-port SRAM wrapper without write mask
// ============================================================================

module jv_sram_sp #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 256,
    localparam int unsigned AW = $clog2(WORDS)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AW-1:0]    addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

`ifdef JV_ASAP7
  // ASAP7 fakeram macros; arrays above 4,096 bits must map to one of them
  if (WORDS == 256 && WIDTH == 256) begin : g_macro_256x256
    fakeram7_256x256 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (en_i)
    );
  end else if (WORDS == 64 && WIDTH == 256) begin : g_macro_64x256
    fakeram7_64x256 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (en_i)
    );
  end else if (WORDS == 128 && WIDTH == 64) begin : g_macro_128x64
    fakeram7_128x64 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (en_i)
    );
  end else begin : g_flops
    if (WORDS * WIDTH > 4096) begin : g_too_big
      $error("jv_sram_sp: %0dx%0d has no ASAP7 macro", WORDS, WIDTH);
    end
    logic [WIDTH-1:0] mem_q [WORDS];
    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (en_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end
`else
  // Simulation and elaboration model: one-cycle read, output held between reads
  logic [WIDTH-1:0] mem_q [WORDS];

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (en_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end
`endif

endmodule
