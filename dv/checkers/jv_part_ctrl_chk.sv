// ============================================================================
// jv_part_ctrl_chk.sv : Bound assertions for jv_part_ctrl
// ============================================================================

module jv_part_ctrl_chk
  import jv_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input epoch_t                  epoch_q,
    input logic                    cfg_wait_q,
    input tile_cfg_t [N_TILES-1:0] tile_cfg_q,
    input bank_cfg_t [N_TILES-1:0] bank_cfg_q,
    input logic      [N_TILES-1:0] sync_valid_q,
    input logic      [N_TILES-1:0] affected,
    input logic      [N_TILES-1:0] tile_clk_en_q,
    input logic      [N_TILES-1:0] tile_iso_q,
    input logic      [N_TILES-1:0] tile_rst_q,
    input logic                    req_valid,
    input logic                    req_ready,
    input logic                    rsp_valid,
    input logic      [        1:0] irq_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Epoch only moves forward, never to the reset epoch, and by at most the
  // number of receivers whose stale values a switch may skip
  epoch_t epoch_step;
  assign epoch_step = epoch_q - $past(epoch_q);

  a_epoch_advance :
  assert property (epoch_q == $past(
      epoch_q
  ) || (epoch_q != '0 && epoch_step <= epoch_t'(2 * N_TILES + 3)))
  else $error("epoch moved other than forward");

  // Configuration holds while acknowledges are awaited
  a_cfg_stable :
  assert property (cfg_wait_q && $past(
      cfg_wait_q
  ) |-> $stable(
      tile_cfg_q
  ) && $stable(
      bank_cfg_q
  ) && $stable(
      sync_valid_q
  ) && $stable(
      epoch_q
  ))
  else $error("configuration changed while acknowledges were awaited");

  // One register response per accepted request, one cycle later
  a_one_response :
  assert property (rsp_valid == $past(req_valid && req_ready))
  else $error("register response without a request or request without response");

  // Interrupts are single-cycle pulses
  a_irq_pulse :
  assert property (irq_o != '0 |=> irq_o == '0)
  else $error("interrupt held longer than one cycle");

  // Tiles outside a sequence keep their clock, isolation and reset
  for (genvar t = 0; t < N_TILES; t++) begin : g_tile
    a_unaffected_stable :
    assert property (!affected[t] && $past(
        !affected[t]
    ) |-> $stable(
        tile_clk_en_q[t]
    ) && $stable(
        tile_iso_q[t]
    ) && $stable(
        tile_rst_q[t]
    ))
    else $error("clock, isolation or reset changed on an unaffected tile %0d", t);
  end

endmodule

bind jv_part_ctrl jv_part_ctrl_chk #(
    .N_TILES(N_TILES)
) u_part_ctrl_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .epoch_q      (epoch_q),
    .cfg_wait_q   (cfg_wait_q),
    .tile_cfg_q   (tile_cfg_q),
    .bank_cfg_q   (bank_cfg_q),
    .sync_valid_q (sync_valid_q),
    .affected     (affected),
    .tile_clk_en_q(tile_clk_en_q),
    .tile_iso_q   (tile_iso_q),
    .tile_rst_q   (tile_rst_q),
    .req_valid    (reg_bus.req_valid),
    .req_ready    (reg_bus.req_ready),
    .rsp_valid    (reg_bus.rsp_valid),
    .irq_o        (irq_o)
);
