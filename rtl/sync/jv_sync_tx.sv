// ============================================================================
// jv_sync_tx.sv : Sync response sender
// ============================================================================

module jv_sync_tx
  import jv_pkg::*;
  import jv_sync_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   [N_TILES-1:0] ready_i,
    input  entry_t [N_TILES-1:0] entry_i,
    output logic   [N_TILES-1:0] sent_o,

    jv_link_if.tx rsp_out
);

  localparam int unsigned CREDIT_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned TILE_IW = (N_TILES > 1) ? $clog2(N_TILES) : 1;

  // ==========================================================================
  // Choice of the next answer
  // ==========================================================================
  logic [N_TILES-1:0]               grant;
  logic [TILE_IW-1:0]               grant_idx;
  logic                             grant_valid;
  logic [   N_VC-1:0][CREDIT_W-1:0] credit_q;
  logic                             send;
  logic                             pick_vc;

  // Either VC may carry a response; VC 0 is used while it has credit
  assign pick_vc = (credit_q[0] == '0);
  assign send    = grant_valid && (credit_q[pick_vc] != '0);
  assign sent_o  = send ? grant : '0;

  jv_rr_arb #(
      .N(N_TILES)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ready_i),
      .advance_i    (send),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  // ==========================================================================
  // Credits
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        credit_q[v] <= CREDIT_W'(VC_DEPTH);
      end
    end else begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        credit_q[v] <= credit_q[v] - CREDIT_W'(send && pick_vc == VC_W'(v))
                       + CREDIT_W'(rsp_out.credit[v]);
      end
    end
  end

  // ==========================================================================
  // Output flit
  // ==========================================================================
  entry_t  chosen;
  rsp_pl_t payload;
  logic    has_data;

  // Only load answers carry data; stores, errors and retries return zero
  assign chosen = entry_i[grant_idx];
  assign has_data       = (chosen.ctl.status == ST_OK) && (chosen.ctl.kind != K_SEND)
                          && (chosen.ctl.kind != K_BELL_WR);
  assign payload.tag = chosen.ctl.tag;
  assign payload.status = chosen.ctl.status;
  assign payload.beat = 2'd0;
  assign payload.data = has_data ? {chosen.data, chosen.data} : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_out.valid <= 1'b0;
    end else begin
      rsp_out.valid <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      rsp_out.vc      <= pick_vc;
      rsp_out.dst     <= '{node: NODE_W'(grant_idx), ep: EP_TILE};
      rsp_out.payload <= payload;
    end
  end

  assign rsp_out.head = 1'b1;
  assign rsp_out.tail = 1'b1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_entry;
  assign unused_entry = ^{chosen.ctl.state, chosen.ctl.part, chosen.ctl.index, chosen.ctl.slot};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
