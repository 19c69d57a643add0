// ============================================================================
// tb_bank_wait.sv : Wait monitor at a shared-memory bank
// ============================================================================

module tb_bank_wait
  import jv_pkg::*;
  import tb_wait_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input int                  node,

    input logic                req_valid,
    input logic                req_head,
    input logic [REQ_PL_W-1:0] req_payload,

    input logic                rsp_valid,
    input logic                rsp_tail,
    input logic [DEST_W-1:0]   rsp_dst,

    input bank_cfg_t           cfg,
    input epoch_t              ack_epoch
);

  int held;
  int site;

  assign site = node * N_KINDS + SITE_BANK;

  function automatic int response_part();
    dest_t destination;
    destination = dest_t'(rsp_dst);
    return destination.ep == EP_TILE ? tile_part[destination.node] : NO_PART;
  endfunction

  // Requests of the watched partition inside the bank, from head in to last
  // response flit out. A cycle with one held and none of its flits leaving
  // is a wait, put down to the response port, the configuration handshake or
  // the bank itself.
  always @(posedge clk) begin
    if (!rst_n) begin
      held = 0;
    end else if (active) begin
      bit own_out;
      own_out = rsp_valid && response_part() == watched_part;
      if (enable && held > 0 && !own_out) begin
        if (rsp_valid) count(site, WAIT_OTHER_LINK);
        else if (cfg.epoch != ack_epoch) count(site, WAIT_SEQUENCE);
        else count(site, WAIT_OWN);
      end
      if (req_valid && req_head && int'(req_payload[61:59]) == watched_part) held++;
      if (own_out && rsp_tail && held > 0) held--;
    end
  end

endmodule
