// ============================================================================
// jv_smem_resv.sv : LR reservations, one per source tile
// ============================================================================

module jv_smem_resv
  import jv_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,

    // Lookup of the source's reservation for the word at issue
    input  logic [NODE_W-1:0]     query_src_i,
    input  logic [BANK_ROW_W-1:0] query_row_i,
    output logic                  query_hit_o,

    // Updates, at most one request per cycle
    input  logic                  set_i,
    input  logic                  drop_src_i,
    input  logic [NODE_W-1:0]     src_i,
    input  logic                  clear_row_i,
    input  logic [BANK_ROW_W-1:0] row_i,
    input  logic                  clear_all_i
);

  logic [MAX_NODES-1:0]                 valid_q;
  logic [MAX_NODES-1:0][BANK_ROW_W-1:0] row_q;

  assign query_hit_o = valid_q[query_src_i] && (row_q[query_src_i] == query_row_i);

  // Valid bits
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_all_i) begin
      valid_q <= '0;
    end else begin
      for (int unsigned t = 0; t < MAX_NODES; t++) begin
        if (clear_row_i && (row_q[t] == row_i)) begin
          valid_q[t] <= 1'b0;
        end
      end
      if (drop_src_i) begin
        valid_q[src_i] <= 1'b0;
      end
      if (set_i) begin
        valid_q[src_i] <= 1'b1;
      end
    end
  end

  // Reserved words, meaningful only while valid
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (set_i) begin
      row_q[src_i] <= row_i;
    end
  end

endmodule
