// ============================================================================
// jv_smem_egress.sv : Bank response queue, beats and credits
// ============================================================================

module jv_smem_egress
  import jv_pkg::*;
  import jv_smem_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,

    // Response of the execute stage; space is reserved at issue
    input  logic                      push_i,
    input  rsp_t                      push_rsp_i,

    // A response left the bank in full
    output logic                      release_o,

    // Response link, send side
    output logic                      out_valid_o,
    output logic                      out_vc_o,
    output logic                      out_head_o,
    output logic                      out_tail_o,
    output dest_t                     out_dst_o,
    output rsp_pl_t                   out_payload_o,
    input  logic [N_VC-1:0]           out_credit_i
);

  localparam int unsigned CRD_W = $clog2(VC_DEPTH + 1);

  localparam int unsigned LAST_BEAT = CHUNKS - 1;

  // ==========================================================================
  // Response queue
  // ==========================================================================
  // The execute stage sends a response directly when the queue is empty.
  logic              q_valid;
  logic              q_push;
  logic              q_pop;
  rsp_t              q_head;

  rsp_t              cur;
  logic              cur_valid;
  logic              bypass;

  assign bypass    = !q_valid;
  assign cur_valid = q_valid || push_i;
  assign cur       = q_valid ? q_head : push_rsp_i;

  // ==========================================================================
  // Beat and VC selection
  // ==========================================================================
  // A new packet takes the VC with more credits. A wide response keeps its
  // VC until the last beat, so its four beats leave back to back.
  logic [N_VC-1:0][CRD_W-1:0] credit_q;
  logic                       busy_q;
  logic [VC_W-1:0]            vc_q;
  logic [CHUNK_W-1:0]         beat_q;

  logic [VC_W-1:0]            vc;
  logic [CHUNK_W-1:0]         beat;
  logic                       last;
  logic                       send;

  assign vc   = busy_q ? vc_q : VC_W'(credit_q[1] > credit_q[0]);
  assign beat = busy_q ? beat_q : '0;
  assign last = !cur.wide || (beat == CHUNK_W'(LAST_BEAT));
  assign send = rst_ni && cur_valid && (credit_q[vc] != '0);

  assign q_push = push_i && !(bypass && send && last);
  assign q_pop  = q_valid && send && last;

  // Space was reserved at issue, and the count is read by the bound checker.
  /* verilator lint_off PINCONNECTEMPTY */
  jv_fifo #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(q_push),
      .push_ready_o(),
      .push_data_i (push_rsp_i),
      .pop_valid_o (q_valid),
      .pop_ready_i (q_pop),
      .pop_data_o  (q_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      vc_q   <= '0;
      beat_q <= '0;
    end else if (send) begin
      busy_q <= !last;
      vc_q   <= vc;
      beat_q <= beat + 1'b1;
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= {N_VC{CRD_W'(VC_DEPTH)}};
    end else begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        credit_q[v] <= credit_q[v] - CRD_W'(send && (vc == VC_W'(v))) + CRD_W'(out_credit_i[v]);
      end
    end
  end

  // ==========================================================================
  // Link outputs
  // ==========================================================================
  assign release_o   = send && last;
  assign out_valid_o = send;
  assign out_vc_o    = vc;
  assign out_head_o  = (beat == '0);
  assign out_tail_o  = last;
  assign out_dst_o   = cur.dst;

  assign out_payload_o = '{
      tag:    cur.tag,
      status: cur.status,
      beat:   cur.wide ? beat : '0,
      data:   cur.wide ? cur.data[beat*FLIT_DATA_W+:FLIT_DATA_W] : cur.data[FLIT_DATA_W-1:0]
  };

endmodule
