// ============================================================================
// jv_sys_req_rx.sv : Request link receiver and packet assembly
// ============================================================================

module jv_sys_req_rx (
    input logic clk_i,
    input logic rst_ni,

    jv_link_if.rx link,

    output logic             pkt_valid_o,
    input  logic             pkt_ready_i,
    output jv_sys_pkg::pkt_t pkt_o
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  localparam int unsigned FLIT_W = 2 + REQ_PL_W;
  localparam int unsigned CNT_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned IDX_W = $clog2(PKT_DATA);

  // ==========================================================================
  // Per-VC input buffers
  // ==========================================================================
  logic [N_VC-1:0]             buf_push;
  logic [N_VC-1:0]             buf_push_ready;
  logic [N_VC-1:0]             buf_valid;
  logic [N_VC-1:0]             buf_pop;
  logic [N_VC-1:0][FLIT_W-1:0] buf_data;
  logic [N_VC-1:0]             credit_q;

  for (genvar v = 0; v < N_VC; v++) begin : g_vc
    logic [CNT_W-1:0] count;

    assign buf_push[v] = rst_ni && link.valid && (link.vc == VC_W'(v));

    jv_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(VC_DEPTH)
    ) u_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(buf_push[v]),
        .push_ready_o(buf_push_ready[v]),
        .push_data_i ({link.head, link.tail, link.payload}),
        .pop_valid_o (buf_valid[v]),
        .pop_ready_i (buf_pop[v]),
        .pop_data_o  (buf_data[v]),
        .count_o     (count)
    );

    // Occupancy is only observed by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_count;
    assign unused_count = ^count;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // A credit goes back for every flit that leaves a buffer
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= buf_pop;
    end
  end

  assign link.credit = rst_ni ? credit_q : '0;

  // ==========================================================================
  // Packet assembly
  // ==========================================================================
  // Packets of one VC arrive whole and in order. The assembler stays on a VC
  // from head to tail and alternates between VCs at packet boundaries.
  logic                mid_q;
  logic    [ VC_W-1:0] cur_vc_q;
  logic    [ VC_W-1:0] last_vc_q;
  logic    [ VC_W-1:0] sel_vc;
  logic                full_q;
  logic                take;
  logic    [IDX_W-1:0] idx_q;
  pkt_t                pkt_q;
  logic                flit_head;
  logic                flit_tail;
  req_pl_t             flit_pl;

  always_comb begin
    if (mid_q) begin
      sel_vc = cur_vc_q;
    end else if (buf_valid[0] && buf_valid[1]) begin
      sel_vc = ~last_vc_q;
    end else begin
      sel_vc = buf_valid[1];
    end
  end

  assign {flit_head, flit_tail, flit_pl} = buf_data[sel_vc];

  assign take = rst_ni && buf_valid[sel_vc] && (!full_q || pkt_ready_i);

  always_comb begin
    buf_pop         = '0;
    buf_pop[sel_vc] = take;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mid_q     <= 1'b0;
      cur_vc_q  <= '0;
      last_vc_q <= '0;
      full_q    <= 1'b0;
      idx_q     <= '0;
    end else begin
      if (pkt_ready_i) begin
        full_q <= 1'b0;
      end
      if (take) begin
        mid_q    <= !flit_tail;
        cur_vc_q <= sel_vc;
        if (flit_tail) begin
          full_q    <= 1'b1;
          last_vc_q <= sel_vc;
        end
        if (flit_head) begin
          idx_q <= '0;
        end else if (idx_q != IDX_W'(PKT_DATA - 1)) begin
          idx_q <= idx_q + 1'b1;
        end
      end
    end
  end

  // Masks clear at the head so that absent data flits write nothing
  always_ff @(posedge clk_i) begin
    if (take) begin
      if (flit_head) begin
        pkt_q.head <= req_head_t'(flit_pl.data);
        pkt_q.mask <= '0;
      end else begin
        pkt_q.data[idx_q] <= flit_pl.data;
        pkt_q.mask[idx_q] <= flit_pl.mask;
      end
    end
  end

  assign pkt_valid_o = full_q;
  assign pkt_o       = pkt_q;

  // Full buffers are excluded by the credits; the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_link;
  assign unused_link = ^{buf_push_ready, link.dst};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
