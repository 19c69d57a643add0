// ============================================================================
// jv_vlsu_queue_chk.sv : Bound assertions for jv_vlsu_queue
// ============================================================================

module jv_vlsu_queue_chk #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 56,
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
    input logic [CNT_W-1:0] count_o,
    input logic [CNT_W-1:0] stored,
    input logic             reading,
    input logic [      1:0] front_count,
    input logic             front_push,
    input logic             front_ready
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_bound :
  assert property (count_o <= CNT_W'(DEPTH));
  a_full_flag :
  assert property ((count_o == CNT_W'(DEPTH)) == !push_ready_o);
  a_count_parts :
  assert property (count_o == stored + CNT_W'(reading) + CNT_W'(front_count));
  a_front_room :
  assert property (front_push |-> front_ready);
  a_empty_pop :
  assert property ((count_o == '0) |-> !pop_valid_o);

  // ==========================================================================
  // Order and data
  // ==========================================================================
  // A copy of every entry in push order, compared at each pop
  logic [WIDTH-1:0] copy_q  [DEPTH];
  logic [PTR_W-1:0] copy_wr_q;
  logic [PTR_W-1:0] copy_rd_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      copy_wr_q <= '0;
      copy_rd_q <= '0;
    end else begin
      if (push) begin
        copy_wr_q <= next_ptr(copy_wr_q);
      end
      if (pop) begin
        copy_rd_q <= next_ptr(copy_rd_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      copy_q[copy_wr_q] <= push_data_i;
    end
  end

  a_pop_data :
  assert property (pop |-> pop_data_o == copy_q[copy_rd_q]);

  c_stored :
  cover property (push && stored != '0);
  c_full :
  cover property (!push_ready_o);

endmodule

bind jv_vlsu_queue jv_vlsu_queue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_vlsu_queue_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .count_o     (count_o),
    .stored      (stored_q),
    .reading     (reading_q),
    .front_count (front_count),
    .front_push  (reading_q || bypass),
    .front_ready (front_ready)
);
