// ============================================================================
// jv_ni_slice.sv : Request skid buffer with registered ready
// ============================================================================

module jv_ni_slice #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Room for one more request in the next cycle, such as a free tag
    input logic allow_i,

    // Requester side
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,

    // Arbiter side
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,
    output logic             parked_o,
    output logic             park_o
);

  // The ready seen by the requester is a flip-flop, so no requester valid
  // reaches another requester's ready. A request passes straight through while
  // the skid entry is empty and waits there when the arbiter does not take it.
  logic             ready_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             take;
  logic             park;
  logic             skid_valid_d;

  assign take = in_valid_i && ready_q;
  assign park = take && !out_ready_i;

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (skid_valid_q && out_ready_i) begin
      skid_valid_d = 1'b0;
    end else if (park) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q      <= !skid_valid_d && allow_i;
      skid_valid_q <= skid_valid_d;
    end
  end

  // Payload, not reset
  always_ff @(posedge clk_i) begin
    if (park) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = ready_q;
  assign out_valid_o = skid_valid_q || take;
  assign out_data_o  = skid_valid_q ? skid_data_q : in_data_i;
  assign parked_o    = skid_valid_q;
  assign park_o      = park;

endmodule
