// ============================================================================
// jv_ref_host_mon.sv : AXI4-Lite host port monitor for the model
// ============================================================================

module jv_ref_host_mon
  import jv_pkg::*;
  import jv_ref_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               awvalid,
    input logic               awready,
    input logic [AXIL_AW-1:0] awaddr,
    input logic               wvalid,
    input logic               wready,
    input logic [AXIL_DW-1:0] wdata,
    input logic [        3:0] wstrb,
    input logic               bvalid,
    input logic               bready,
    input logic [        1:0] bresp,
    input logic               arvalid,
    input logic               arready,
    input logic [AXIL_AW-1:0] araddr,
    input logic               rvalid,
    input logic               rready,
    input logic [AXIL_DW-1:0] rdata,
    input logic [        1:0] rresp
);

  jv_ref_model        model;
  logic [AXIL_AW-1:0] aw_addr;
  logic [AXIL_DW-1:0] w_data;
  logic [        3:0] w_strb;
  bit                 aw_have;
  bit                 w_have;
  logic [AXIL_AW-1:0] read_addr[$];

  initial begin
    model = jv_ref_model::get();
  end

  // A write executes once both its AW and W transfers are in
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_have = 1'b0;
      w_have  = 1'b0;
      read_addr.delete();
    end else begin
      if (awvalid && awready) begin
        aw_addr = awaddr;
        aw_have = 1'b1;
      end
      if (wvalid && wready) begin
        w_data = wdata;
        w_strb = wstrb;
        w_have = 1'b1;
      end
      if (aw_have && w_have) begin
        model.host_write_issue({aw_addr[AXIL_AW-1:2], 2'b00}, w_data, w_strb);
        aw_have = 1'b0;
        w_have  = 1'b0;
      end
      if (bvalid && bready) begin
        model.host_write_done(bresp);
      end
      if (arvalid && arready) begin
        read_addr.push_back({araddr[AXIL_AW-1:2], 2'b00});
        model.host_read_issue();
      end
      if (rvalid && rready) begin
        if (read_addr.size() == 0) begin
          model.fail("host read data without a read address");
        end else begin
          model.host_read(read_addr.pop_front(), rdata, rresp);
        end
      end
    end
  end

endmodule
