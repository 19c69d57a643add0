// ============================================================================
// jv_vseq_opq_chk.sv : Bound assertions for jv_vseq_opq
// ============================================================================

module jv_vseq_opq_chk #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic             push_ready_o,
    input logic [WIDTH-1:0] push_data_i,
    input logic             pop_valid_o,
    input logic             pop_ready_i,
    input logic [WIDTH-1:0] pop_data_o,
    input logic [CNT_W-1:0] count_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Occupancy and flags
  a_count_bound :
  assert property (count_o <= CNT_W'(DEPTH));
  a_empty_flag :
  assert property ((count_o == '0) == !pop_valid_o);
  a_full_flag :
  assert property ((count_o == CNT_W'(DEPTH)) == !push_ready_o);

  a_count_step :
  assert property ($past(
      rst_ni
  ) |-> count_o == $past(
      count_o
  ) + CNT_W'($past(
      push_valid_i && push_ready_o
  )) - CNT_W'($past(
      pop_valid_o && pop_ready_i
  )));

  // Words leave in the order they came
  logic [WIDTH-1:0] model[$];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (pop_valid_o && pop_ready_i) void'(model.pop_front());
      if (push_valid_i && push_ready_o) model.push_back(push_data_i);
    end
  end

  logic head_ok;

  always_comb begin
    head_ok = 1'b1;
    if (pop_valid_o) head_ok = (model.size() != 0) && (pop_data_o == model[0]);
  end

  a_head_order :
  assert property (head_ok);

endmodule

bind jv_vseq_opq jv_vseq_opq_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_opq_chk (.*);
