// ============================================================================
// jv_tcm_if.sv : Requester port into the tile TCM
// ============================================================================

interface jv_tcm_if #(
    parameter int unsigned DATA_W = 64
);

  localparam int unsigned MASK_W = DATA_W / 8;

  // Request
  logic                              req_valid;
  logic                              req_ready;
  jv_pkg::tcm_op_e                   req_op;
  jv_pkg::size_e                     req_size;
  logic [jv_pkg::TCM_ADDR_W-1:0]     req_addr;
  logic [DATA_W-1:0]                 req_wdata;
  logic [MASK_W-1:0]                 req_wmask;

  // Response, one per request, in request order, always accepted
  logic                              rsp_valid;
  logic [DATA_W-1:0]                 rsp_rdata;

  modport requester(output req_valid, output req_op, output req_size, output req_addr,
                    output req_wdata, output req_wmask, input req_ready,
                    input rsp_valid, input rsp_rdata);

  modport tcm(input req_valid, input req_op, input req_size, input req_addr,
              input req_wdata, input req_wmask, output req_ready,
              output rsp_valid, output rsp_rdata);

  modport mon(input req_valid, input req_op, input req_size, input req_addr,
              input req_wdata, input req_wmask, input req_ready,
              input rsp_valid, input rsp_rdata);

endinterface
