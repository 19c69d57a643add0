// ============================================================================
// jv_vseq_opq.sv : Operand queue with its head in a fixed register
// ============================================================================

module jv_vseq_opq #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  logic [WIDTH-1:0] push_data_i,

    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o,

    output logic [CNT_W-1:0] count_o
);

  // Words shift down on a pop, so the head leaves a register without a
  // read multiplexer and the issue logic behind it starts early in the cycle
  logic [WIDTH-1:0] slot_q  [DEPTH];
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] fill;
  logic             push;
  logic             pop;

  assign push_ready_o = (count_q != CNT_W'(DEPTH));
  assign pop_valid_o  = (count_q != '0);
  assign pop_data_o   = slot_q[0];
  assign count_o      = count_q;

  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign fill         = count_q - CNT_W'(pop);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= fill + CNT_W'(push);
    end
  end

  // Data storage, not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < DEPTH; k++) begin
      if (push && fill == CNT_W'(k)) begin
        slot_q[k] <= push_data_i;
      end else if (pop && k + 1 < DEPTH) begin
        slot_q[k] <= slot_q[(k+1<DEPTH)?k+1 : k];
      end
    end
  end

endmodule
