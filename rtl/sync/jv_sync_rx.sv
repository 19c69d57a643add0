// ============================================================================
// jv_sync_rx.sv : Sync request intake and decode
// ============================================================================

module jv_sync_rx
  import jv_pkg::*;
  import jv_sync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    jv_link_if.rx req_in,

    output logic     op_valid_o,
    output tile_op_t op_o
);

  // ==========================================================================
  // Input register
  // ==========================================================================
  // Every flit is taken in the cycle it arrives and its credit goes back at
  // once, so the request input never stalls.
  logic               in_valid_q;
  logic    [VC_W-1:0] in_vc_q;
  logic               in_head_q;
  logic               in_tail_q;
  req_pl_t            in_payload_q;
  logic    [N_VC-1:0] credit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      credit_q   <= '0;
    end else begin
      in_valid_q <= req_in.valid;
      for (int unsigned v = 0; v < N_VC; v++) begin
        credit_q[v] <= req_in.valid && (req_in.vc == VC_W'(v));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_in.valid) begin
      in_vc_q      <= req_in.vc;
      in_head_q    <= req_in.head;
      in_tail_q    <= req_in.tail;
      in_payload_q <= req_in.payload;
    end
  end

  assign req_in.credit = rst_ni ? credit_q : '0;

  // ==========================================================================
  // Decode of a head flit
  // ==========================================================================
  req_head_t             head;
  logic      [     15:0] offset;
  logic                  is_load;
  logic                  is_store;
  logic                  in_block;
  logic                  high_clear;
  kind_e                 kind;
  logic      [IDX_W-1:0] index;

  assign head       = req_head_t'(in_payload_q.data);
  assign offset     = head.addr[15:0];
  assign high_clear = (head.addr[NET_ADDR_W-1:16] == '0) && (head.size <= SZ_8);
  assign is_load    = (head.op == OP_READ);
  assign is_store   = (head.op == OP_WRITE);
  assign in_block   = (offset[11:8] == 4'h0);
  assign index      = offset[7:6];

  always_comb begin
    kind = K_ERROR;
    if (high_clear && in_block && offset[15:12] == SOFS_BARRIER[15:12]) begin
      if (offset[5:3] == SREG_DATA && is_load) begin
        kind = K_BARRIER;
      end
    end else if (high_clear && in_block && offset[15:12] == SOFS_MBOX[15:12]) begin
      if (offset[5:3] == SREG_DATA) begin
        kind = is_load ? K_RECV : (is_store ? K_SEND : K_ERROR);
      end else if (offset[5:3] == SREG_STATUS && is_load) begin
        kind = K_STATUS;
      end
    end else if (high_clear && offset[15:3] == SOFS_BELL[15:3]) begin
      kind = is_load ? K_BELL_RD : (is_store ? K_BELL_WR : K_ERROR);
    end
  end

  // ==========================================================================
  // Packet assembly per VC
  // ==========================================================================
  // A head is held until its tail arrives. Only the first data flit carries
  // a sync store; longer packets are errors and their data is dropped.
  tile_op_t [  N_VC-1:0] hold_q;
  logic     [  N_VC-1:0] first_data_q;
  logic     [  N_VC-1:0] lane_q;
  logic     [  N_VC-1:0] flit_vc;
  tile_op_t              head_op;
  logic     [WORD_W-1:0] store_word;
  logic     [       7:0] store_mask;
  logic     [WORD_W-1:0] masked_word;

  assign flit_vc = in_valid_q ? N_VC'(1) << in_vc_q : '0;

  assign head_op.tile = head.src.node;
  assign head_op.tag = head.tag;
  assign head_op.kind = kind;
  assign head_op.index = index;
  assign head_op.data = '0;

  always_comb begin
    store_word = in_payload_q.data[63:0];
    store_mask = in_payload_q.mask[7:0];
    if (lane_q[in_vc_q]) begin
      store_word = in_payload_q.data[127:64];
      store_mask = in_payload_q.mask[15:8];
    end
    for (int unsigned b = 0; b < 8; b++) begin
      masked_word[8*b+:8] = store_mask[b] ? store_word[8*b+:8] : 8'd0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned v = 0; v < N_VC; v++) begin
      if (flit_vc[v] && in_head_q) begin
        hold_q[v]       <= head_op;
        first_data_q[v] <= 1'b1;
        lane_q[v]       <= offset[3];
      end else if (flit_vc[v]) begin
        first_data_q[v] <= 1'b0;
        if (first_data_q[v]) begin
          hold_q[v].data <= masked_word;
        end
      end
    end
  end

  // ==========================================================================
  // Completed request
  // ==========================================================================
  logic     op_valid_q;
  tile_op_t op_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= in_valid_q && in_tail_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q && in_tail_q) begin
      if (in_head_q) begin
        op_q <= head_op;
      end else begin
        op_q <= hold_q[in_vc_q];
        if (first_data_q[in_vc_q]) begin
          op_q.data <= masked_word;
        end
      end
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o       = op_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_head;
  assign unused_head = ^{head.rsvd, head.epoch, head.part, head.src.ep, offset[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
