// ============================================================================
// jv_rst_sync.sv : Reset synchronizer
// ============================================================================

module jv_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // Assertion and release both take STAGES clocks. Every flip-flop in the
  // design resets synchronously, so no asynchronous path is needed here.
  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[STAGES-2:0], rst_ni};
  end

  assign rst_no = sync_q[STAGES-1];

endmodule
