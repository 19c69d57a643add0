// ============================================================================
// jv_sys_wait_chk.sv : Bound assertions for jv_sys_wait
// ============================================================================

module jv_sys_wait_chk (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input logic [jv_sys_pkg::N_WAIT-1:0] valid_q,
    input logic                          in_push_i,
    input logic                          full_o,
    input logic                          leave_valid_o,
    input logic                          leave_i,
    input logic [jv_sys_pkg::LINE_W-1:0] leave_line,
    input logic                          leave_write,
    input logic                          leave_older_same,

    // Order table and claims
    input logic              [ jv_sys_pkg::N_RD_SLOTS-1:0]                         tbl_rd_out_i,
    input logic              [ jv_sys_pkg::N_RD_SLOTS-1:0][jv_sys_pkg::LINE_W-1:0] tbl_rd_line_i,
    input logic              [ jv_sys_pkg::N_WR_SLOTS-1:0]                         tbl_wr_out_i,
    input logic              [ jv_sys_pkg::N_WR_SLOTS-1:0][jv_sys_pkg::LINE_W-1:0] tbl_wr_line_i,
    input logic              [jv_sys_pkg::N_DMA_SLOTS-1:0]                         dma_rd_claim_i,
    input logic              [jv_sys_pkg::N_DMA_SLOTS-1:0]                         dma_wr_claim_i,
    input jv_sys_pkg::span_t [jv_sys_pkg::N_DMA_SLOTS-1:0]                         dma_span_i,
    input logic              [      jv_sys_pkg::N_DMA-1:0]                         chan_claim_i,
    input logic              [      jv_sys_pkg::N_DMA-1:0]                         chan_to_dram_i,
    input logic              [      jv_sys_pkg::N_DMA-1:0][jv_sys_pkg::LINE_W-1:0] chan_first_i,
    input logic              [      jv_sys_pkg::N_DMA-1:0][jv_sys_pkg::LINE_W-1:0] chan_last_i
);

  import jv_sys_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Registered conditions are checked against the live table and claims
  a_leave_clear :
  assert property (leave_i |-> !order_wait(
      leave_line,
      leave_write,
      tbl_rd_out_i,
      tbl_rd_line_i,
      tbl_wr_out_i,
      tbl_wr_line_i,
      dma_rd_claim_i,
      dma_wr_claim_i,
      dma_span_i,
      chan_claim_i,
      chan_to_dram_i,
      chan_first_i,
      chan_last_i
  ));
  a_leave_in_order :
  assert property (leave_i |-> !leave_older_same);
  a_leave_valid :
  assert property (leave_i |-> leave_valid_o);
  a_push_room :
  assert property (in_push_i |-> !full_o);
  a_full :
  assert property (full_o == (valid_q == '1));

  c_full_push_refused :
  cover property (full_o && leave_valid_o);

endmodule

bind jv_sys_wait jv_sys_wait_chk u_sys_wait_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .valid_q         (valid_q),
    .in_push_i       (in_push_i),
    .full_o          (full_o),
    .leave_valid_o   (leave_valid_o),
    .leave_i         (leave_i),
    .leave_line      (line_q[leave_entry]),
    .leave_write     (write_q[leave_entry]),
    .leave_older_same(|(older_q[leave_entry] & same_q[leave_entry] & valid_q)),
    .tbl_rd_out_i    (tbl_rd_out_i),
    .tbl_rd_line_i   (tbl_rd_line_i),
    .tbl_wr_out_i    (tbl_wr_out_i),
    .tbl_wr_line_i   (tbl_wr_line_i),
    .dma_rd_claim_i  (dma_rd_claim_i),
    .dma_wr_claim_i  (dma_wr_claim_i),
    .dma_span_i      (dma_span_i),
    .chan_claim_i    (chan_claim_i),
    .chan_to_dram_i  (chan_to_dram_i),
    .chan_first_i    (chan_first_i),
    .chan_last_i     (chan_last_i)
);
