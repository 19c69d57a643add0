// ============================================================================
// jv_fifo_chk.sv : Bound assertions for jv_fifo
// ============================================================================

module jv_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic             push_ready_o,
    input logic [WIDTH-1:0] push_data_i,
    input logic             pop_valid_o,
    input logic             pop_ready_i,
    input logic [CNT_W-1:0] count_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Occupancy bound
  a_count_bound: assert property (count_o <= CNT_W'(DEPTH));

  // Valid and ready agree with the count
  a_empty_flag: assert property ((count_o == '0) == !pop_valid_o);
  a_full_flag: assert property ((count_o == CNT_W'(DEPTH)) == !push_ready_o);

  // Count moves by the handshakes of the previous cycle, once out of reset
  a_count_step: assert property (
    $past(rst_ni) |-> count_o == $past(count_o)
               + CNT_W'($past(push_valid_i && push_ready_o))
               - CNT_W'($past(pop_valid_o && pop_ready_i))
  ) else $error("jv_fifo count step");

  // Held push data does not change under backpressure
  a_push_stable: assert property (
    push_valid_i && !push_ready_o |=> !push_valid_i || $stable(push_data_i)
  );

endmodule

bind jv_fifo jv_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (.*);
