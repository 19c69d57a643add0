// ============================================================================
// tb_fetch_latency.sv : Request-to-last-beat latency at a requester port
// ============================================================================

module tb_fetch_latency
  import jv_pkg::*;
(
    input logic               clk,
    input logic               rst_ni,
    input logic [31:0]        target,
    input logic               req_valid,
    input logic               req_ready,
    input logic [PADDR_W-1:0] req_addr,
    input logic               rsp_valid,
    input logic               rsp_ready,
    input logic               rsp_last
);

  // Responses return in request order, so a queue pairs them up
  longint unsigned issued[$];
  logic [PADDR_W-1:0] addresses[$];
  longint unsigned cycle;
  int               first_latency;
  int unsigned      n_requests;

  initial begin
    first_latency = -1;
    n_requests    = 0;
    cycle         = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_ni) begin
      issued.delete();
      addresses.delete();
    end else begin
      if (rsp_valid && rsp_ready && rsp_last && issued.size() > 0) begin
        longint unsigned start;
        logic [PADDR_W-1:0] addr;
        start = issued.pop_front();
        addr  = addresses.pop_front();
        if ((addr >> WORD_OFS_W) == (target >> WORD_OFS_W) && first_latency < 0) begin
          first_latency = int'(cycle - start);
        end
      end
      if (req_valid && req_ready) begin
        issued.push_back(cycle);
        addresses.push_back(req_addr);
        n_requests++;
      end
    end
  end

endmodule
