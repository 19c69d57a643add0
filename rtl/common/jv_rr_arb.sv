// ============================================================================
// jv_rr_arb.sv : Round-robin arbiter with lockable grant
// ============================================================================

module jv_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,

    input  logic [N-1:0]     req_i,
    // Advance the priority pointer past the current grant
    input  logic             advance_i,
    output logic [N-1:0]     grant_o,
    output logic [IDX_W-1:0] grant_idx_o,
    output logic             grant_valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_plain;

  assign masked_req = req_i & mask_q;

  // Lowest set bit of each request vector
  assign pick_masked = masked_req & (~masked_req + 1'b1);
  assign pick_plain  = req_i & (~req_i + 1'b1);

  assign grant_o       = (masked_req != '0) ? pick_masked : pick_plain;
  assign grant_valid_o = (req_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_idx_o = IDX_W'(i);
      end
    end
  end

  // Priority pointer: requesters above the last grant come first
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      mask_q <= ~((grant_o << 1) - 1'b1);
    end
  end

endmodule
