// ============================================================================
// jv_vlsu_seg_chk.sv : Bound assertions for segment load windows
// ============================================================================

module jv_vlsu_seg_chk (
    input logic clk_i,
    input logic rst_ni,

    input logic       put,
    input logic [2:0] piece,
    input logic       window_done,
    input logic       load_free,
    input logic       drain_valid,
    input logic       entry_fire,
    input logic       returned
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Pieces of the window being read
  // ==========================================================================
  logic [2:0] pieces_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pieces_q <= '0;
    end else if (put) begin
      pieces_q <= window_done ? '0 : pieces_q + 1'b1;
    end
  end

  a_piece_order :
  assert property (put |-> piece == pieces_q);

  a_end_no_partial_window :
  assert property (returned |-> pieces_q == '0);

  // ==========================================================================
  // Drain
  // ==========================================================================
  a_window_into_free_drain :
  assert property (put && window_done |-> load_free);

  a_drain_owns_write_port :
  assert property (drain_valid |-> !entry_fire);

  c_window_behind_drain :
  cover property (put && window_done && drain_valid);

endmodule

bind jv_vlsu_ret jv_vlsu_seg_chk u_vlsu_seg_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .put        (consume && seg_entry && entry.group),
    .piece      (entry.pos[2:0]),
    .window_done(window_done),
    .load_free  (drain_free),
    .drain_valid(drain_valid),
    .entry_fire (entry_fire),
    .returned   (returned_o)
);
