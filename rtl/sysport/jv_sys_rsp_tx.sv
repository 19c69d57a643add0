// ============================================================================
// jv_sys_rsp_tx.sv : Response packet sender onto the mesh
// ============================================================================

module jv_sys_rsp_tx (
    input logic clk_i,
    input logic rst_ni,

    input logic [jv_sys_pkg::N_RD_SLOTS-1:0] rd_done_i,
    input logic [jv_sys_pkg::N_RD_SLOTS-1:0] rd_err_i,
    input jv_sys_pkg::rsp_info_t [jv_sys_pkg::N_RD_SLOTS-1:0] rd_info_i,
    input logic [jv_sys_pkg::N_RD_SLOTS-1:0][2*jv_sys_pkg::BEAT_W-1:0] rd_data_i,
    output logic [jv_sys_pkg::N_RD_SLOTS-1:0] rd_release_o,
    input logic [jv_sys_pkg::N_WR_SLOTS-1:0] wr_done_i,
    input logic [jv_sys_pkg::N_WR_SLOTS-1:0] wr_err_i,
    input jv_sys_pkg::rsp_info_t [jv_sys_pkg::N_WR_SLOTS-1:0] wr_info_i,
    output logic [jv_sys_pkg::N_WR_SLOTS-1:0] wr_release_o,
    input logic ex_done_i,
    input jv_sys_pkg::rsp_info_t ex_info_i,
    output logic ex_release_o,

    jv_link_if.tx link
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  // ==========================================================================
  // Sources
  // ==========================================================================
  // Requesters of the arbiter: read slots, then write slots, then the
  // refused-operation slot.
  localparam int unsigned N_SRC = N_RD_SLOTS + N_WR_SLOTS + 1;
  localparam int unsigned SRC_W = $clog2(N_SRC);
  localparam int unsigned WR_LO = N_RD_SLOTS;
  localparam int unsigned EX_SRC = N_RD_SLOTS + N_WR_SLOTS;
  localparam int unsigned CRED_W = $clog2(VC_DEPTH + 1);

  typedef logic [SRC_W-1:0] src_t;

  logic [N_SRC-1:0] arb_req;
  logic [N_SRC-1:0] arb_grant;
  src_t             arb_idx;
  logic             arb_valid;
  logic             start;

  assign arb_req = {ex_done_i, wr_done_i, rd_done_i};

  jv_rr_arb #(
      .N(N_SRC)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (arb_req),
      .advance_i    (start),
      .grant_o      (arb_grant),
      .grant_idx_o  (arb_idx),
      .grant_valid_o(arb_valid)
  );

  // ==========================================================================
  // Packet in progress
  // ==========================================================================
  logic              cur_valid_q;
  src_t              cur_src_q;
  logic [       1:0] cur_flit_q;
  logic [  VC_W-1:0] cur_vc_q;
  logic [CRED_W-1:0] credit_q    [N_VC];

  src_t              src;
  logic [       1:0] flit;
  logic [  VC_W-1:0] vc;
  logic [  VC_W-1:0] vc_new;
  logic              send;
  logic              last;

  assign src    = cur_valid_q ? cur_src_q : arb_idx;
  assign flit   = cur_valid_q ? cur_flit_q : 2'd0;
  assign vc_new = VC_W'(credit_q[1] > credit_q[0]);
  assign vc     = cur_valid_q ? cur_vc_q : vc_new;
  assign send   = rst_ni && (cur_valid_q || arb_valid) && (credit_q[vc] != '0);
  assign start  = send && !cur_valid_q;

  // ==========================================================================
  // Flit contents
  // ==========================================================================
  logic                     is_read;
  logic                     is_write;
  logic      [  SLOT_W-1:0] slot;
  rsp_info_t                info;
  logic                     err;
  logic                     multi;
  logic      [         1:0] chunk;
  logic                     chunk_valid;
  logic      [2*BEAT_W-1:0] word;
  rsp_pl_t                  payload;

  assign is_read  = (src < src_t'(WR_LO));
  assign is_write = !is_read && (src != src_t'(EX_SRC));
  assign slot     = is_read ? src[SLOT_W-1:0] : SLOT_W'(src - src_t'(WR_LO));

  always_comb begin
    if (is_read) begin
      info = rd_info_i[slot];
      err  = rd_err_i[slot];
    end else if (is_write) begin
      info = wr_info_i[slot];
      err  = wr_err_i[slot];
    end else begin
      info = ex_info_i;
      err  = 1'b1;
    end
  end

  // Read data above 16 bytes goes out as four beats of the 64-byte word. A
  // 32-byte read fills half of it, and the other half is sent as zeros.
  assign multi       = is_read && !err && (info.size > SZ_16);
  assign last        = !multi || (flit == 2'd3);
  assign chunk       = multi ? flit : info.offset[5:4];
  assign chunk_valid = is_read && !err && (info.size != SZ_32 || chunk[1] == info.offset[5]);
  assign word        = rd_data_i[slot];

  always_comb begin
    payload        = '0;
    payload.tag    = info.tag;
    payload.status = err ? ST_ERR : ST_OK;
    payload.beat   = multi ? flit : 2'd0;
    if (chunk_valid) begin
      payload.data = word[chunk*FLIT_DATA_W+:FLIT_DATA_W];
    end
  end

  // ==========================================================================
  // State and credits
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_src_q   <= '0;
      cur_flit_q  <= '0;
      cur_vc_q    <= '0;
    end else if (send) begin
      cur_valid_q <= !last;
      cur_src_q   <= src;
      cur_flit_q  <= flit + 1'b1;
      cur_vc_q    <= vc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        credit_q[v] <= CRED_W'(VC_DEPTH);
      end
    end else begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        credit_q[v] <= credit_q[v] + CRED_W'(link.credit[v]) - CRED_W'(send && vc == VC_W'(v));
      end
    end
  end

  always_comb begin
    rd_release_o = '0;
    wr_release_o = '0;
    ex_release_o = 1'b0;
    if (send && last) begin
      if (is_read) begin
        rd_release_o[slot] = 1'b1;
      end else if (is_write) begin
        wr_release_o[slot] = 1'b1;
      end else begin
        ex_release_o = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Link output register
  // ==========================================================================
  logic               out_valid_q;
  logic    [VC_W-1:0] out_vc_q;
  logic               out_head_q;
  logic               out_tail_q;
  dest_t              out_dst_q;
  rsp_pl_t            out_payload_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_vc_q      <= vc;
      out_head_q    <= (flit == 2'd0);
      out_tail_q    <= last;
      out_dst_q     <= info.dst;
      out_payload_q <= payload;
    end
  end

  assign link.valid   = rst_ni && out_valid_q;
  assign link.vc      = out_vc_q;
  assign link.head    = out_head_q;
  assign link.tail    = out_tail_q;
  assign link.dst     = out_dst_q;
  assign link.payload = out_payload_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_grant;
  assign unused_grant = ^{arb_grant, info.offset[3:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
