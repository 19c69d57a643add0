// ============================================================================
// jv_ref_axi_mon.sv : AXI4 monitor of the DMA bursts for the model
// ============================================================================

module jv_ref_axi_mon
  import jv_pkg::*;
  import jv_ref_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                awvalid,
    input logic                awready,
    input logic [AXI_ID_W-1:0] awid,
    input logic [  AXI_AW-1:0] awaddr,
    input logic                wvalid,
    input logic                wready,
    input logic [  AXI_DW-1:0] wdata,
    input logic                wlast,
    input logic                bvalid,
    input logic                bready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [  AXI_AW-1:0] araddr,
    input logic                rvalid,
    input logic                rready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [  AXI_DW-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast
);

  localparam int          FIRST_DMA_ID = 12;
  localparam int unsigned BEAT_BYTES   = AXI_DW / 8;

  jv_ref_model         model;
  logic [AXI_ID_W-1:0] aw_id  [$];
  logic [  AXI_AW-1:0] aw_addr[$];
  int unsigned         w_beat;
  logic [  AXI_AW-1:0] ar_addr[DMA_ORDER_CHANNELS][$];
  int unsigned         r_beat [DMA_ORDER_CHANNELS];

  initial begin
    model = jv_ref_model::get();
  end

  // W beats follow AW order, R beats of one ID follow its AR order
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_id.delete();
      aw_addr.delete();
      w_beat = 0;
      for (int c = 0; c < DMA_ORDER_CHANNELS; c++) begin
        ar_addr[c].delete();
        r_beat[c] = 0;
      end
    end else begin
      if (awvalid && awready) begin
        aw_id.push_back(awid);
        aw_addr.push_back(awaddr);
      end
      if (wvalid && wready && aw_id.size() != 0) begin
        if (int'(aw_id[0]) >= FIRST_DMA_ID) begin
          model.dma_order_beat(int'(aw_id[0]) - FIRST_DMA_ID, 1'b1,
                               longint'(aw_addr[0]) + longint'(w_beat * BEAT_BYTES), wdata, 1'b0);
        end
        w_beat++;
        if (wlast) begin
          w_beat = 0;
          void'(aw_id.pop_front());
          void'(aw_addr.pop_front());
        end
      end
      if (bvalid && bready && int'(bid) >= FIRST_DMA_ID && bresp != AXI_OKAY) begin
        model.dma_order_beat(int'(bid) - FIRST_DMA_ID, 1'b1, 0, '0, 1'b1);
      end
      if (arvalid && arready && int'(arid) >= FIRST_DMA_ID) begin
        ar_addr[int'(arid)-FIRST_DMA_ID].push_back(araddr);
      end
      if (rvalid && rready && int'(rid) >= FIRST_DMA_ID) begin
        int c;
        c = int'(rid) - FIRST_DMA_ID;
        if (ar_addr[c].size() != 0) begin
          model.dma_order_beat(c, 1'b0, longint'(ar_addr[c][0]) + longint'(r_beat[c] * BEAT_BYTES),
                               rdata, rresp != AXI_OKAY);
          r_beat[c]++;
          if (rlast) begin
            r_beat[c] = 0;
            void'(ar_addr[c].pop_front());
          end
        end
      end
    end
  end

endmodule
