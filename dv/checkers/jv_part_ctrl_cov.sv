// ============================================================================
// jv_part_ctrl_cov.sv : Power gating and commit result cover points
// ============================================================================

module jv_part_ctrl_cov
  import jv_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Register bus
    input logic              req_valid,
    input logic              req_ready,
    input logic              req_write,
    input logic [REG_AW-1:0] req_addr,
    input logic              rsp_valid,
    input logic [REG_DW-1:0] rsp_rdata,

    // Power switches
    input logic [N_TILES-1:0] pwr_req,
    input logic [N_TILES-1:0] pwr_ack
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Power gate and power-up timeout
  // ==========================================================================
  // A power-up drops the request and waits for the acknowledge to fall. A
  // request raised again before that is the timeout's power-down.
  logic [N_TILES-1:0] pwr_req_q;
  logic [N_TILES-1:0] up_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pwr_req_q <= '0;
      up_wait_q <= '0;
    end else begin
      pwr_req_q <= pwr_req;
      up_wait_q <= (up_wait_q | (pwr_req_q & ~pwr_req)) & pwr_ack & ~pwr_req;
    end
  end

  c_reconf_power_gate :
  cover property ((pwr_req & ~pwr_req_q) != '0);
  c_reconf_power_timeout :
  cover property ((pwr_req & ~pwr_req_q & up_wait_q) != '0);

  // ==========================================================================
  // Commit results
  // ==========================================================================
  // Taken from the answers to PART_STATUS reads, so a result counts once a
  // test reads it
  logic         status_read_q;
  logic         result_valid;
  part_result_e result;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_read_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      status_read_q <= !req_write && (req_addr[11:2] == REG_PART_STATUS[11:2]);
    end else if (rsp_valid) begin
      status_read_q <= 1'b0;
    end
  end

  assign result_valid = rsp_valid && status_read_q;
  assign result       = part_result_e'(rsp_rdata[6:4]);

  c_result_ok :
  cover property (result_valid && result == PRES_OK);
  c_result_invalid :
  cover property (result_valid && result == PRES_INVALID);
  c_result_busy :
  cover property (result_valid && result == PRES_BUSY);
  c_result_drain_timeout :
  cover property (result_valid && result == PRES_DRAIN_TIMEOUT);
  c_result_pwr_timeout :
  cover property (result_valid && result == PRES_PWR_TIMEOUT);
  c_result_gate_timeout :
  cover property (result_valid && result == PRES_GATE_TIMEOUT);
  c_result_aborted :
  cover property (result_valid && result == PRES_ABORTED);

endmodule

bind jv_part_ctrl jv_part_ctrl_cov #(
    .N_TILES(N_TILES)
) u_part_ctrl_cov (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_valid(reg_bus.req_valid),
    .req_ready(reg_bus.req_ready),
    .req_write(reg_bus.req_write),
    .req_addr (reg_bus.req_addr),
    .rsp_valid(reg_bus.rsp_valid),
    .rsp_rdata(reg_bus.rsp_rdata),
    .pwr_req  (tile_pwr_req_o),
    .pwr_ack  (tile_pwr_ack_i)
);
