// ============================================================================
// jv_smem_array_free.sv : Bank storage with free read data
// ============================================================================

// Stands in for jv_smem_array in the bank proofs. Read data is left
// undriven, so the solver picks any word on every cycle. The control
// properties hold for every value, which makes the cut sound for them.
module jv_smem_array
  import jv_pkg::*;
  import jv_smem_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,

    input  logic                  en_i,
    input  logic                  we_i,
    input  logic [BANK_ROW_W-1:0] row_i,
    input  logic [WORD_W-1:0]     wdata_i,

    output logic [WORD_W-1:0]     rdata_o
);

endmodule
