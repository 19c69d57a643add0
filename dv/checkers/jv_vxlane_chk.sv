// ============================================================================
// jv_vxlane_chk.sv : Bound assertions for the cross-lane unit
// ============================================================================

module jv_vxlane_chk
  import jv_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command and completion
    input logic cmd_valid,
    input logic cmd_ready,
    input logic done_valid,

    // Engine states
    input logic in_slide,
    input logic in_reduce,
    input logic in_save,

    // Slide unit
    input logic slide_start,
    input logic slide_rd_en,
    input logic slide_valid,
    input logic slide_last,

    // Reduction unit
    input logic reduce_start,
    input logic reduce_rd_en,
    input logic reduce_done,

    // VRF port
    input logic vrf_rd_en,
    input logic vrf_wr_en
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Command and completion
  // ==========================================================================
  a_one_done :
  assert property (done_valid |=> !done_valid);
  a_no_take_while_busy :
  assert property (done_valid |-> !cmd_ready);
  a_taken_then_busy :
  assert property (cmd_valid && cmd_ready |=> !cmd_ready);

  // ==========================================================================
  // Engines
  // ==========================================================================
  // Each engine drives the read port only in its own state, and a slide
  // produces its registers back to back from the first to the last.
  a_slide_owns_reads :
  assert property (slide_rd_en |-> in_slide);
  a_reduce_owns_reads :
  assert property (reduce_rd_en |-> in_reduce);
  a_slide_output_in_state :
  assert property (slide_valid |-> in_slide);
  a_slide_back_to_back :
  assert property (slide_valid && !slide_last |=> slide_valid);
  a_slide_latency :
  assert property (slide_start |-> ##[1:10] (slide_valid && slide_last));
  a_reduce_done_in_state :
  assert property (reduce_done |-> in_reduce);
  a_reduce_latency :
  assert property (reduce_start |-> ##[3:15] reduce_done);
  a_reduce_reads_back_to_back :
  assert property (reduce_start |=> reduce_rd_en);
  a_save_alone :
  assert property (in_save |-> !vrf_wr_en && !vrf_rd_en);

  // ==========================================================================
  c_slide :
  cover property (slide_valid && slide_last);
  c_reduce :
  cover property (reduce_done);
  c_save :
  cover property (in_save);

endmodule

bind jv_vxlane jv_vxlane_chk u_vxlane_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cmd_valid   (ctrl.cmd_valid),
    .cmd_ready   (ctrl.cmd_ready),
    .done_valid  (ctrl.done_valid),
    .in_slide    (state_q == ST_SLIDE),
    .in_reduce   (state_q == ST_REDUCE),
    .in_save     (state_q == ST_SAVE),
    .slide_start (slide_start_q),
    .slide_rd_en (slide_rd_en),
    .slide_valid (slide_valid),
    .slide_last  (slide_last),
    .reduce_start(reduce_start_q),
    .reduce_rd_en(reduce_rd_en),
    .reduce_done (reduce_done),
    .vrf_rd_en   (vrf.rd_en),
    .vrf_wr_en   (vrf.wr_en)
);
