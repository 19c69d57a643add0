// ============================================================================
// jv_smem_array.sv : Bank storage of sixteen SRAM macros
// ============================================================================

module jv_smem_array
  import jv_pkg::*;
  import jv_smem_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,

    // Access decided in this cycle, performed by the macros in the next
    input  logic                  en_i,
    input  logic                  we_i,
    input  logic [BANK_ROW_W-1:0] row_i,
    input  logic [WORD_W-1:0]     wdata_i,

    // Word of the read decided two cycles earlier
    output logic [WORD_W-1:0]     rdata_o
);

  logic [SRAM_DEPTH-1:0][WORD_W-1:0] macro_rdata;
  logic [SRAM_SEL_W-1:0]             sel;

  logic [SRAM_DEPTH-1:0]             en_q;
  logic                              we_q;
  logic [SRAM_AW-1:0]                addr_q;
  logic [WORD_W-1:0]                 wdata_q;
  logic [SRAM_DEPTH-1:0]             rd_row_q;

  assign sel = row_i[BANK_ROW_W-1:SRAM_AW];

  // ==========================================================================
  // Access register
  // ==========================================================================
  // Every macro pin is driven by a flip-flop of its own row enable or of the
  // shared address, write enable and data. Address and data are loaded in
  // every cycle, because a macro samples them only while its enable is set.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q     <= '0;
      rd_row_q <= '0;
    end else begin
      for (int unsigned d = 0; d < SRAM_DEPTH; d++) begin
        en_q[d] <= en_i && (sel == SRAM_SEL_W'(d));
      end
      rd_row_q <= we_q ? '0 : en_q;
    end
  end

  always_ff @(posedge clk_i) begin
    we_q    <= we_i;
    addr_q  <= row_i[SRAM_AW-1:0];
    wdata_q <= wdata_i;
  end

  // ==========================================================================
  // Macros, eight rows of two
  // ==========================================================================
  for (genvar d = 0; d < SRAM_DEPTH; d++) begin : g_depth
    for (genvar c = 0; c < SRAM_COLS; c++) begin : g_col
      jv_sram_sp #(
          .WORDS(SRAM_WORDS),
          .WIDTH(SRAM_WIDTH)
      ) u_sram (
          .clk_i  (clk_i),
          .en_i   (en_q[d]),
          .we_i   (we_q),
          .addr_i (addr_q),
          .wdata_i(wdata_q[c*SRAM_WIDTH+:SRAM_WIDTH]),
          .rdata_o(macro_rdata[d][c*SRAM_WIDTH+:SRAM_WIDTH])
      );
    end
  end

  // ==========================================================================
  // Read select
  // ==========================================================================
  // One AND-OR level on the macro outputs, selected by the registered row
  // of the read
  always_comb begin
    rdata_o = '0;
    for (int unsigned d = 0; d < SRAM_DEPTH; d++) begin
      rdata_o |= macro_rdata[d] & {WORD_W{rd_row_q[d]}};
    end
  end

endmodule
