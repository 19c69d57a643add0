// ============================================================================
// jv_reg_if.sv : Host register bus from the AXI4-Lite block
// ============================================================================

interface jv_reg_if;

  // One access at a time; the subordinate answers each request exactly once
  logic                          req_valid;
  logic                          req_ready;
  logic                          req_write;
  logic [jv_pkg::REG_AW-1:0]     req_addr;
  logic [jv_pkg::REG_DW-1:0]     req_wdata;
  logic [jv_pkg::REG_DW/8-1:0]   req_wstrb;

  logic                          rsp_valid;
  logic [jv_pkg::REG_DW-1:0]     rsp_rdata;
  logic                          rsp_err;

  modport manager(output req_valid, output req_write, output req_addr, output req_wdata,
                  output req_wstrb, input req_ready,
                  input rsp_valid, input rsp_rdata, input rsp_err);

  modport sub(input req_valid, input req_write, input req_addr, input req_wdata,
              input req_wstrb, output req_ready,
              output rsp_valid, output rsp_rdata, output rsp_err);

  modport mon(input req_valid, input req_write, input req_addr, input req_wdata,
              input req_wstrb, input req_ready,
              input rsp_valid, input rsp_rdata, input rsp_err);

endinterface
