// ============================================================================
// jv_ref_mem_mon.sv : Requester port monitor at the network interface
// ============================================================================

module jv_ref_mem_mon
  import jv_pkg::*;
  import jv_ref_pkg::*;
#(
    parameter int unsigned TILE   = 0,
    parameter int unsigned PORT   = 0,
    parameter int unsigned DATA_W = 64
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   req_valid,
    input logic                   req_ready,
    input op_e                    req_op,
    input size_e                  req_size,
    input logic [PADDR_W-1:0]     req_addr,
    input logic [DATA_W-1:0]      req_wdata,
    input logic [DATA_W/8-1:0]    req_wmask,
    input logic                   rsp_valid,
    input logic                   rsp_ready,
    input status_e                rsp_status,
    input logic [1:0]             rsp_beat,
    input logic                   rsp_last,
    input logic [FLIT_DATA_W-1:0] rsp_data
);

  jv_ref_model model;

  initial begin
    model = jv_ref_model::get();
  end

  // The request is taken before the response so that a response in the
  // acceptance cycle still finds its request.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (req_valid && req_ready) begin
        model.tile_request(TILE, PORT, DATA_W, req_op, req_size, req_addr, 512'(req_wdata),
                           64'(req_wmask));
      end
      if (rsp_valid && rsp_ready) begin
        model.tile_response(TILE, PORT, rsp_status, rsp_beat, rsp_last, rsp_data);
      end
    end
  end

endmodule
