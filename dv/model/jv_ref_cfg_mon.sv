// ============================================================================
// jv_ref_cfg_mon.sv : Configuration sideband monitor for tiles and banks
// ============================================================================

module jv_ref_cfg_mon
  import jv_pkg::*;
  import jv_ref_pkg::*;
#(
    parameter int unsigned N_NODES = 16
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input tile_cfg_t [N_NODES-1:0]  tile_cfg,
    input epoch_t    [N_NODES-1:0]  tile_ack,
    input bank_cfg_t [N_NODES-1:0]  bank_cfg,
    input epoch_t    [N_NODES-1:0]  bank_ack
);

  jv_ref_model model;
  logic        after_reset;
  epoch_t      tile_ack_q[N_NODES];
  epoch_t      bank_ack_q[N_NODES];

  initial begin
    model = jv_ref_model::get();
  end

  // A configuration takes effect when its receiver acknowledges its epoch.
  // The first cycle out of reset checks the reset table instead.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      after_reset <= 1'b1;
    end else begin
      after_reset <= 1'b0;
      for (int n = 0; n < N_NODES; n++) begin
        if (after_reset) begin
          if (!model.cfg_equal(tile_cfg[n].part, model.reset_cfg())) begin
            model.fail($sformatf("tile %0d configuration after reset differs from the reset table",
                                 n));
          end
          if (!bank_cfg[n].owned || bank_cfg[n].owner != '0) begin
            model.fail($sformatf("bank %0d owner after reset is not partition 0", n));
          end
        end else begin
          if (tile_ack[n] != tile_ack_q[n] && tile_ack[n] == tile_cfg[n].epoch) begin
            model.set_tile_cfg(n, tile_cfg[n].part);
          end
          if (bank_ack[n] != bank_ack_q[n] && bank_ack[n] == bank_cfg[n].epoch) begin
            model.set_bank_owner(n, bank_cfg[n].owned, bank_cfg[n].owner);
          end
        end
        tile_ack_q[n] <= tile_ack[n];
        bank_ack_q[n] <= bank_ack[n];
      end
    end
  end

endmodule
