// ============================================================================
// jv_vlsu_queue.sv : FIFO held in a register file macro
// ============================================================================

module jv_vlsu_queue #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 56,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o,
    output logic [CNT_W-1:0] count_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned RF_WORDS = 64;
  localparam int unsigned RF_WIDTH = 64;
  localparam int unsigned RF_AW = $clog2(RF_WORDS);
  localparam int unsigned FRONT = 3;
  localparam int unsigned FRONT_W = $clog2(FRONT + 1);

  if (WIDTH > RF_WIDTH || DEPTH > RF_WORDS) begin : g_too_big
    $error("jv_vlsu_queue: %0dx%0d does not fit the register file", DEPTH, WIDTH);
  end

  // ==========================================================================
  // Counts and pointers
  // ==========================================================================
  // Entries sit in the front FIFO, on their way out of the register file, or
  // in the register file. The front is filled straight from the push while
  // the register file holds nothing, so an entry can leave in the cycle
  // after its push. A read is started only when the front has room for it
  // without counting the pop, so the read enable leaves flip-flops.
  logic [   CNT_W-1:0] count_q;
  logic [   CNT_W-1:0] stored_q;
  logic [   RF_AW-1:0] wr_ptr_q;
  logic [   RF_AW-1:0] rd_ptr_q;
  logic                reading_q;
  logic [ FRONT_W-1:0] front_count;
  logic                push;
  logic                pop;
  logic                bypass;
  logic                store;
  logic                read;

  assign push_ready_o = (count_q != CNT_W'(DEPTH));
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign bypass       = push && (stored_q == '0) && !reading_q && (front_count != FRONT_W'(FRONT));
  assign store        = push && !bypass;
  assign read         = (stored_q != '0) &&
                        ((CNT_W + 1)'(front_count) + (CNT_W + 1)'(reading_q) < (CNT_W + 1)'(FRONT));
  assign count_o      = count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q   <= '0;
      stored_q  <= '0;
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      reading_q <= 1'b0;
    end else begin
      count_q   <= count_q + CNT_W'(push) - CNT_W'(pop);
      stored_q  <= stored_q + CNT_W'(store) - CNT_W'(read);
      reading_q <= read;
      if (store) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [RF_WIDTH-1:0] rd_word;
  logic [   WIDTH-1:0] front_data;
  logic                front_ready;

  jv_rf_1r1w #(
      .WORDS(RF_WORDS),
      .WIDTH(RF_WIDTH)
  ) u_rf (
      .clk_i    (clk_i),
      .rd_en_i  (read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_word),
      .wr_en_i  (store),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(RF_WIDTH'(push_data_i))
  );

  assign front_data = reading_q ? rd_word[WIDTH-1:0] : push_data_i;

  jv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(FRONT)
  ) u_front (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(reading_q || bypass),
      .push_ready_o(front_ready),
      .push_data_i (front_data),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .count_o     (front_count)
  );

  // A read is started only with room in the front, and the top bits of the
  // word are padding
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = front_ready ^ (^rd_word);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
