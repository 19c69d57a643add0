// ============================================================================
// jv_ni_slice_chk.sv : Bound assertions for jv_ni_slice
// ============================================================================

module jv_ni_slice_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_o,
    input logic             skid_valid_q
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Requests pass in order, one for one
  a_out_hold :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  else $error("jv_ni_slice: offered request changed under backpressure");

  a_pass_through :
  assert property (
    in_valid_i && in_ready_o |-> out_valid_o && (skid_valid_q || out_data_o == in_data_i)
  )
  else $error("jv_ni_slice: accepted request not offered");

  a_no_overrun :
  assert property (skid_valid_q |-> !in_ready_o)
  else $error("jv_ni_slice: request taken while the skid entry is full");

  // Held requester data does not change under backpressure
  a_in_stable :
  assert property (in_valid_i && !in_ready_o |=> !in_valid_i || $stable(in_data_i));

endmodule

bind jv_ni_slice jv_ni_slice_chk #(.WIDTH(WIDTH)) u_ni_slice_chk (.*);
