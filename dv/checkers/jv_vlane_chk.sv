// ============================================================================
// jv_vlane_chk.sv : Bound assertions for the vector lane
// ============================================================================

module jv_vlane_chk
  import jv_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue and hold
    input logic valid,
    input logic ready,
    input logic take,
    input logic take_long,
    input logic hold_q,

    // Divider and write stage
    input logic div_busy,
    input logic div_done,
    input logic s3_valid_q,
    input logic s4_release_q,

    // Arithmetic write-back
    input logic              wb_valid,
    input logic              vxsat,
    input logic              wr_en,
    input logic [VREG_W-1:0] wr_reg,
    input logic [LANE_W-1:0] wr_data,
    input logic [LANE_W-1:0] wr_bits,

    // External writes
    input logic              ld_wr_en,
    input logic [VREG_W-1:0] ld_wr_reg,
    input logic              xl_wr_en,
    input logic [VREG_W-1:0] xl_wr_reg
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // One write per cycle on the arithmetic port
  // ==========================================================================
  // The write stage has two sources, the pipeline and the divider. Both
  // loading it in one cycle would drop a write.
  a_one_source :
  assert property (!(div_done && s3_valid_q));
  a_fixed_latency :
  assert property (take && !take_long |-> ##4 wb_valid);
  a_write_caused :
  assert property (wb_valid && !s4_release_q |-> $past(take && !take_long, 4));
  a_write_is_wb :
  assert property (wr_en == wb_valid);
  a_vxsat_with_wb :
  assert property (vxsat |-> wb_valid);

  // ==========================================================================
  // Ready while a long operation runs
  // ==========================================================================
  a_long_holds :
  assert property (take_long |=> !ready);
  a_ready_low_in_divide :
  assert property (div_busy |-> !ready);
  a_ready_stable_in_divide :
  assert property (div_busy && $past(div_busy) |-> $stable(ready));
  a_hold_ends_at_write :
  assert property ($fell(hold_q) |-> $past(wb_valid && s4_release_q));
  a_no_take_in_hold :
  assert property (hold_q |-> !take);

  // ==========================================================================
  // Write data of enabled bits is known
  // ==========================================================================
  // A two-state simulation never fires this. It is meant for four-state runs.
  a_data_known :
  assert property (wr_en |-> !$isunknown(wr_data & wr_bits));

  // ==========================================================================
  // No two ports write one register in a cycle
  // ==========================================================================
  a_ld_xl_apart :
  assert property (ld_wr_en && xl_wr_en |-> ld_wr_reg != xl_wr_reg);
  a_ld_arith_apart :
  assert property (ld_wr_en && wr_en && wr_bits != '0 |-> ld_wr_reg != wr_reg);
  a_xl_arith_apart :
  assert property (xl_wr_en && wr_en && wr_bits != '0 |-> xl_wr_reg != wr_reg);

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_long :
  cover property (take_long);
  c_divide_done :
  cover property (div_done);
  c_back_to_back :
  cover property (take ##1 take ##1 take ##1 take);
  c_vxsat :
  cover property (vxsat);
  c_stalled :
  cover property (valid && !ready);

endmodule

bind jv_vlane jv_vlane_chk u_vlane_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid       (arith.valid),
    .ready       (arith.ready),
    .take        (take),
    .take_long   (take_long),
    .hold_q      (hold_q),
    .div_busy    (div_busy),
    .div_done    (div_done),
    .s3_valid_q  (s3_valid_q),
    .s4_release_q(s4_release_q),
    .wb_valid    (arith.wb_valid),
    .vxsat       (arith.vxsat),
    .wr_en       (wr_en),
    .wr_reg      (wr_reg),
    .wr_data     (wr_data),
    .wr_bits     (wr_bits),
    .ld_wr_en    (vlsu_ld.wr_en),
    .ld_wr_reg   (vlsu_ld.wr_reg),
    .xl_wr_en    (vxl.wr_en),
    .xl_wr_reg   (vxl.wr_reg)
);
