// ============================================================================
// jv_part_ctrl_chk.sv : Bound assertions for jv_part_ctrl
// ============================================================================

module jv_part_ctrl_chk
  import jv_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned N_PART  = 8,
    parameter int unsigned N_DMA   = 4
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input epoch_t                                epoch_q,
    input logic                                  cfg_wait_q,
    input logic                                  busy,
    input tile_cfg_t    [N_TILES-1:0]            tile_cfg_q,
    input bank_cfg_t    [N_TILES-1:0]            bank_cfg_q,
    input logic         [N_TILES-1:0]            sync_valid_q,
    input logic         [N_TILES-1:0]            affected,
    input logic         [N_TILES-1:0]            stop,
    input logic         [N_TILES-1:0]            await_tile,
    input logic         [N_TILES-1:0]            bank_change,
    input logic         [N_TILES-1:0]            release_set,
    input logic         [N_DMA-1:0]              dma_affected,
    input logic         [N_TILES-1:0]            tile_quiesce_q,
    input logic         [N_TILES-1:0]            tile_quiesced_q,
    input logic         [N_TILES-1:0]            draining_q,
    input logic         [N_DMA-1:0]              dma_hold_q,
    input logic         [N_DMA-1:0]              dma_idle_q,
    input epoch_t       [N_TILES-1:0]            tile_ack_q,
    input epoch_t       [N_TILES-1:0]            bank_ack_q,
    input epoch_t                                sys_ack_q,
    input epoch_t                                sync_ack_q,
    input logic         [N_TILES-1:0]            tile_clk_en_q,
    input logic         [N_TILES-1:0]            tile_iso_q,
    input logic         [N_TILES-1:0]            tile_rst_q,
    input logic         [N_TILES-1:0]            tile_pwr_req_q,
    input logic         [N_TILES-1:0]            ack_hold_q,
    input logic         [N_TILES-1:0]            tile_rst,
    input logic         [N_TILES-1:0]            tile_iso,
    input logic         [N_TILES-1:0]            ack_hold,
    input part_cfg_t    [N_PART-1:0]             active_part,
    input logic [                           4:0] seq_state,
    input part_result_e                          result,
    input logic                                  req_valid,
    input logic                                  req_ready,
    input logic                                  rsp_valid,
    input logic                                  req_write,
    input logic         [REG_AW-1:0]             req_addr,
    input logic         [REG_DW-1:0]             rsp_rdata,
    input logic                                  rsp_err,
    input logic         [N_TILES-1:0]            halt,
    input logic         [N_TILES-1:0]            start,
    input logic         [1:0]                    irq_o
);

  // Sequencer states, with the encoding of jv_part_seq. Enum items are not
  // referenced through the hierarchy because Verilator cannot bind them.
  localparam logic [4:0] STATE_BOOT    = 5'd0;
  localparam logic [4:0] STATE_IDLE    = 5'd1;
  localparam logic [4:0] STATE_ABORT   = 5'd8;
  localparam logic [4:0] STATE_RELEASE = 5'd11;

  logic releasing;
  logic aborting;
  logic idle;

  assign releasing = (seq_state == STATE_RELEASE);
  assign aborting  = (seq_state == STATE_ABORT);
  assign idle      = (seq_state == STATE_IDLE) || (seq_state == STATE_BOOT);

  localparam int unsigned QUIESCE_RT = 6;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  epoch_t                  start_epoch_q;
  part_cfg_t [N_PART-1:0]  start_part_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || idle) begin
      start_epoch_q <= epoch_q;
      start_part_q  <= active_part;
    end
  end

  // ==========================================================================
  // Epoch and configuration
  // ==========================================================================
  // Epoch only moves forward, never to the reset epoch, and by at most the
  // number of receivers whose stale values a switch may skip
  epoch_t epoch_step;
  assign epoch_step = epoch_q - $past(epoch_q);

  a_epoch_advance :
  assert property (epoch_q == $past(
      epoch_q
  ) || (epoch_q != '0 && epoch_step <= epoch_t'(2 * N_TILES + 3)))
  else $error("epoch moved other than forward");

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

  // ==========================================================================
  // Register bus and interrupts
  // ==========================================================================
  a_one_response :
  assert property (rsp_valid == $past(req_valid && req_ready))
  else $error("register response without a request or request without response");

  a_irq_pulse :
  assert property (irq_o != '0 |=> irq_o == '0)
  else $error("interrupt held longer than one cycle");

  a_irq_one_hot :
  assert property (irq_o != 2'b11)
  else $error("done and error interrupt in one cycle");

  // ==========================================================================
  // Drain before switch
  // ==========================================================================
  // Cycles each tile has held quiesce and each channel its hold
  logic [N_TILES-1:0][3:0] quiesce_age_q;
  logic [N_DMA-1:0][3:0]   hold_age_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (!rst_ni || !tile_quiesce_q[t]) begin
        quiesce_age_q[t] <= '0;
      end else if (quiesce_age_q[t] != '1) begin
        quiesce_age_q[t] <= quiesce_age_q[t] + 1'b1;
      end
    end
    for (int unsigned c = 0; c < N_DMA; c++) begin
      if (!rst_ni || !dma_hold_q[c]) begin
        hold_age_q[c] <= '0;
      end else if (hold_age_q[c] != '1) begin
        hold_age_q[c] <= hold_age_q[c] + 1'b1;
      end
    end
  end

  logic switch_now;
  logic drained;

  assign switch_now = epoch_q != $past(epoch_q);

  always_comb begin
    drained = 1'b1;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (stop[t] && !(tile_quiesce_q[t] && tile_quiesced_q[t]
                       && quiesce_age_q[t] >= 4'(QUIESCE_RT))) begin
        drained = 1'b0;
      end
    end
    for (int unsigned c = 0; c < N_DMA; c++) begin
      if (dma_affected[c] && !(dma_hold_q[c] && dma_idle_q[c]
                               && hold_age_q[c] >= 4'(QUIESCE_RT))) begin
        drained = 1'b0;
      end
    end
  end

  // The epoch moves two cycles after the drain check
  a_switch_drained :
  assert property (switch_now |-> $past(drained, 2))
  else $error("epoch switched before every affected tile and channel drained");

  // ==========================================================================
  // Release after every acknowledge
  // ==========================================================================
  logic all_acked;

  always_comb begin
    all_acked = (sys_ack_q == epoch_q) && (sync_ack_q == epoch_q);
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (await_tile[t] && tile_ack_q[t] != epoch_q) all_acked = 1'b0;
      if (bank_change[t] && bank_ack_q[t] != epoch_q) all_acked = 1'b0;
    end
  end

  a_release_acked :
  assert property (releasing |-> $past(all_acked) && $past((tile_rst_q & await_tile) == '0))
  else $error("tiles released before every acknowledge of the new epoch");

  // A power request that rises after the switch belongs to a gate handshake
  a_release_before_gate :
  assert property (($rose(tile_pwr_req_q) != '0) && epoch_q != start_epoch_q
                   |-> (tile_quiesce_q & release_set) == '0)
  else $error("gate handshake started before the running tiles were released");

  // ==========================================================================
  // Abort keeps the old table
  // ==========================================================================
  a_abort_old_table :
  assert property (aborting |=> epoch_q == start_epoch_q && active_part == start_part_q
                   && draining_q == '0 && dma_hold_q == '0)
  else $error("abort changed the table or epoch, or left marks and holds");

  a_reject_old_table :
  assert property (irq_o[1] && result inside {PRES_INVALID, PRES_DRAIN_TIMEOUT,
                                              PRES_PWR_TIMEOUT, PRES_ABORTED}
                   |-> epoch_q == start_epoch_q && active_part == start_part_q)
  else $error("a failed commit changed the table or epoch");

  // ==========================================================================
  // Hold in reset after array reset
  // ==========================================================================
  // The hold is set by the reset itself, so the first cycle after it is left out
  a_ack_hold_isolated :
  assert property ((ack_hold & ~(tile_rst & tile_iso)) == '0)
  else $error("tile held for its power acknowledge is not in reset and isolated");

  a_ack_hold_only_falls :
  assert property ($past(rst_ni) |-> (ack_hold_q & ~$past(ack_hold_q)) == '0)
  else $error("power acknowledge hold rose after array reset");

  // ==========================================================================
  // Tile STATUS after a reset
  // ==========================================================================
  // A tile counts as fresh from its reset, or the array reset, to its next
  // START pulse, and every STATUS read of a fresh tile under halt is halted.
  localparam int unsigned TILE_IDX_W = $clog2(N_TILES);
  localparam logic [REG_AW-1:0] TILE_END = REG_TILE_BASE + REG_AW'(N_TILES * TILE_REG_STRIDE);

  logic [   N_TILES-1:0] fresh_q;
  logic                  status_read;
  logic [TILE_IDX_W-1:0] status_tile;
  logic                  status_due_q;

  assign status_read = req_valid && req_ready && !req_write && (req_addr >= REG_TILE_BASE)
                       && (req_addr < TILE_END) && (req_addr[4:2] == TREG_STATUS[4:2]);
  assign status_tile = req_addr[5+:TILE_IDX_W];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fresh_q      <= '1;
      status_due_q <= 1'b0;
    end else begin
      fresh_q      <= (fresh_q | tile_rst) & ~start;
      status_due_q <= status_read && fresh_q[status_tile] && halt[status_tile];
    end
  end

  a_status_halted_after_reset :
  assert property (status_due_q |-> rsp_valid && !rsp_err && rsp_rdata[TSTAT_HALTED])
  else $error("STATUS of a tile not started since its reset read without HALTED");

  // ==========================================================================
  // Unaffected tiles
  // ==========================================================================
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
    ) && $stable(
        tile_cfg_q[t]
    ))
    else $error("clock, isolation, reset or configuration changed on unaffected tile %0d", t);

    a_unaffected_no_quiesce :
    assert property ($rose(tile_quiesce_q[t]) |-> affected[t])
    else $error("quiesce raised on unaffected tile %0d", t);

    a_unaffected_no_drain_mark :
    assert property ($rose(draining_q[t]) |-> affected[t])
    else $error("draining mark set on unaffected tile %0d", t);
  end

endmodule

bind jv_part_ctrl jv_part_ctrl_chk #(
    .N_TILES(N_TILES),
    .N_PART (N_PART),
    .N_DMA  (N_DMA)
) u_part_ctrl_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .epoch_q        (epoch_q),
    .cfg_wait_q     (cfg_wait_q),
    .busy           (busy),
    .tile_cfg_q     (tile_cfg_q),
    .bank_cfg_q     (bank_cfg_q),
    .sync_valid_q   (sync_valid_q),
    .affected       (affected),
    .stop           (u_seq.stop_q),
    .await_tile     (u_seq.await_tile_q),
    .bank_change    (u_seq.bank_change_q),
    .release_set    (u_seq.release_q),
    .dma_affected   (u_seq.dma_affected_q),
    .tile_quiesce_q (tile_quiesce_q),
    .tile_quiesced_q(tile_quiesced_q),
    .draining_q     (draining_q),
    .dma_hold_q     (dma_hold_q),
    .dma_idle_q     (dma_idle_q),
    .tile_ack_q     (tile_ack_q),
    .bank_ack_q     (bank_ack_q),
    .sys_ack_q      (sys_ack_q),
    .sync_ack_q     (sync_ack_q),
    .tile_clk_en_q  (tile_clk_en_q),
    .tile_iso_q     (tile_iso_q),
    .tile_rst_q     (tile_rst_q),
    .tile_pwr_req_q (tile_pwr_req_q),
    .ack_hold_q     (ack_hold_q),
    .tile_rst       (tile_rst),
    .tile_iso       (tile_iso),
    .ack_hold       (ack_hold),
    .active_part    (active_part),
    .seq_state      (u_seq.state_q),
    .result         (result),
    .req_valid      (reg_bus.req_valid),
    .req_ready      (reg_bus.req_ready),
    .rsp_valid      (reg_bus.rsp_valid),
    .req_write      (reg_bus.req_write),
    .req_addr       (reg_bus.req_addr),
    .rsp_rdata      (reg_bus.rsp_rdata),
    .rsp_err        (reg_bus.rsp_err),
    .halt           (halt),
    .start          (start),
    .irq_o          (irq_o)
);
