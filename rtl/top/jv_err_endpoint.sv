// ============================================================================
// jv_err_endpoint.sv : Endpoint answering every request with an error
// ============================================================================

module jv_err_endpoint (
    input  logic   clk_i,
    input  logic   rst_ni,

    jv_link_if.rx  req_in,
    jv_link_if.tx  rsp_out
);

  import jv_pkg::*;

  localparam int unsigned CREDIT_W = $clog2(VC_DEPTH + 1);

  typedef struct packed {
    logic    head;
    dest_t   dst;
    req_pl_t payload;
  } flit_t;

  // ==========================================================================
  // Input buffers, one per VC
  // ==========================================================================
  logic  [N_VC-1:0] buf_valid;
  logic  [N_VC-1:0] buf_pop;
  flit_t [N_VC-1:0] buf_flit;

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
    logic                          push;
    logic                          push_ready;
    logic [$clog2(VC_DEPTH+1)-1:0] count;

    assign push = req_in.valid && (req_in.vc == VC_W'(vc));

    jv_fifo #(
        .WIDTH($bits(flit_t)),
        .DEPTH(VC_DEPTH)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push),
        .push_ready_o(push_ready),
        .push_data_i ({req_in.head, req_in.dst, req_in.payload}),
        .pop_valid_o (buf_valid[vc]),
        .pop_ready_i (buf_pop[vc]),
        .pop_data_o  (buf_flit[vc]),
        .count_o     (count)
    );

    // The stop sends only with a credit, so the buffer never overflows
    logic unused_flow;
    assign unused_flow = ^{push_ready, count};
  end

  // ==========================================================================
  // Answer heads, drop data flits
  // ==========================================================================
  logic [CREDIT_W-1:0] rsp_credit_q;
  logic                rsp_send;
  logic                pick_vc;
  req_head_t           head;

  // Only the source and tag of a request head are needed for its answer
  logic unused_head;
  assign unused_head = ^{head.rsvd, head.epoch, head.part, head.addr, head.size, head.op};

  // VC 0 first; a data flit is dropped at once, a head waits for a credit
  assign pick_vc = !buf_valid[0];
  assign head    = req_head_t'(buf_flit[pick_vc].payload.data);
  assign rsp_send = buf_valid[pick_vc] && buf_flit[pick_vc].head && (rsp_credit_q != '0);

  always_comb begin
    buf_pop = '0;
    if (buf_valid[pick_vc] && (!buf_flit[pick_vc].head || rsp_send)) begin
      buf_pop[pick_vc] = 1'b1;
    end
  end

  // Credits back to the stop, one per flit taken out
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_in.credit <= '0;
    end else begin
      req_in.credit <= buf_pop;
    end
  end

  // Responses always on VC 0
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_credit_q <= CREDIT_W'(VC_DEPTH);
    end else begin
      rsp_credit_q <= rsp_credit_q - CREDIT_W'(rsp_send) + CREDIT_W'(rsp_out.credit[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_out.valid <= 1'b0;
    end else begin
      rsp_out.valid <= rsp_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_send) begin
      rsp_out.dst     <= head.src;
      rsp_out.payload <= RSP_PL_W'({head.tag, ST_ERR, 2'd0, {FLIT_DATA_W{1'b0}}});
    end
  end

  assign rsp_out.vc   = 1'b0;
  assign rsp_out.head = 1'b1;
  assign rsp_out.tail = 1'b1;

endmodule
