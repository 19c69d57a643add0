// ============================================================================
// jv_mem_if.sv : Requester port into the network interface
// ============================================================================

interface jv_mem_if #(
    parameter int unsigned DATA_W = 64
);

  localparam int unsigned MASK_W = DATA_W / 8;

  // Request
  logic                              req_valid;
  logic                              req_ready;
  jv_pkg::op_e                       req_op;
  jv_pkg::size_e                     req_size;
  logic [jv_pkg::PADDR_W-1:0]        req_addr;
  logic [DATA_W-1:0]                 req_wdata;
  logic [MASK_W-1:0]                 req_wmask;

  // Response, one per request, returned in request order
  logic                              rsp_valid;
  logic                              rsp_ready;
  jv_pkg::status_e                   rsp_status;
  logic [1:0]                        rsp_beat;
  logic                              rsp_last;
  logic [jv_pkg::FLIT_DATA_W-1:0]    rsp_data;

  modport requester(output req_valid, output req_op, output req_size, output req_addr,
                    output req_wdata, output req_wmask, input req_ready,
                    input rsp_valid, input rsp_status, input rsp_beat, input rsp_last,
                    input rsp_data, output rsp_ready);

  modport ni(input req_valid, input req_op, input req_size, input req_addr,
             input req_wdata, input req_wmask, output req_ready,
             output rsp_valid, output rsp_status, output rsp_beat, output rsp_last,
             output rsp_data, input rsp_ready);

  modport mon(input req_valid, input req_op, input req_size, input req_addr,
              input req_wdata, input req_wmask, input req_ready,
              input rsp_valid, input rsp_status, input rsp_beat, input rsp_last,
              input rsp_data, input rsp_ready);

endinterface
