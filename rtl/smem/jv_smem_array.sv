// ============================================================================
// jv_smem_array.sv : Bank storage of sixteen SRAM macros
// ============================================================================

module jv_smem_array
  import jv_pkg::*;
  import jv_smem_pkg::*;
(
    input  logic                  clk_i,

    input  logic                  en_i,
    input  logic                  we_i,
    input  logic [BANK_ROW_W-1:0] row_i,
    input  logic [WORD_W-1:0]     wdata_i,

    // Macro row of the read issued in the previous cycle
    input  logic [SRAM_SEL_W-1:0] rd_sel_i,
    output logic [WORD_W-1:0]     rdata_o
);

  logic [SRAM_DEPTH-1:0][WORD_W-1:0] macro_rdata;
  logic [SRAM_SEL_W-1:0]             wr_sel;
  logic [SRAM_AW-1:0]                macro_addr;

  assign wr_sel     = row_i[BANK_ROW_W-1:SRAM_AW];
  assign macro_addr = row_i[SRAM_AW-1:0];

  // ==========================================================================
  // Macros, eight rows of two
  // ==========================================================================
  for (genvar d = 0; d < SRAM_DEPTH; d++) begin : g_depth
    logic macro_en;

    assign macro_en = en_i && (wr_sel == SRAM_SEL_W'(d));

    for (genvar c = 0; c < SRAM_COLS; c++) begin : g_col
      jv_sram_sp #(
          .WORDS(SRAM_WORDS),
          .WIDTH(SRAM_WIDTH)
      ) u_sram (
          .clk_i  (clk_i),
          .en_i   (macro_en),
          .we_i   (we_i),
          .addr_i (macro_addr),
          .wdata_i(wdata_i[c*SRAM_WIDTH+:SRAM_WIDTH]),
          .rdata_o(macro_rdata[d][c*SRAM_WIDTH+:SRAM_WIDTH])
      );
    end
  end

  // ==========================================================================
  // Read select
  // ==========================================================================
  // One AND-OR level on the macro outputs, so they meet the register after
  // one mux as the SRAM timing rule asks.
  always_comb begin
    rdata_o = '0;
    for (int unsigned d = 0; d < SRAM_DEPTH; d++) begin
      rdata_o |= macro_rdata[d] & {WORD_W{rd_sel_i == SRAM_SEL_W'(d)}};
    end
  end

endmodule
