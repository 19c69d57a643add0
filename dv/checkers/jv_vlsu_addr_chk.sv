// ============================================================================
// jv_vlsu_addr_chk.sv : Bound assertions for address generation
// ============================================================================

module jv_vlsu_addr_chk
  import jv_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            start,
    input logic            indexed,
    input logic            ix_push,
    input logic            ix_pop,
    input logic [     1:0] ix_count,
    input logic            step,
    input logic            streamed,
    input logic [VL_W-1:0] elem,
    input logic [VL_W-3:0] fetch_group,
    input logic [VL_W-1:0] evl
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Index queue
  // ==========================================================================
  a_ix_push_room :
  assert property (ix_push |-> ix_count < 2'd2);

  a_ix_pop_held :
  assert property (ix_pop |-> ix_count != '0);

  a_ix_count_range :
  assert property (ix_count <= 2'd2);

  // The queue head holds the group of the present element
  a_ix_head_group :
  assert property (indexed && !streamed && !start && ix_count != '0 && elem < evl |->
                   fetch_group - elem[VL_W-1:2] == (VL_W - 2)'(ix_count));

  a_ix_step_ready :
  assert property (indexed && !streamed && step |-> ix_count != '0);

  c_ix_full :
  cover property (ix_count == 2'd2 && ix_pop && ix_push);

endmodule

bind jv_vlsu_addr jv_vlsu_addr_chk u_vlsu_addr_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start      (start),
    .indexed    (busy_q && cmd_q.indexed),
    .ix_push    (ix_push),
    .ix_pop     (ix_pop),
    .ix_count   (ix_count_q),
    .step       (step),
    .streamed   (streamed),
    .elem       (elem_q),
    .fetch_group(fetch_q[VL_W-1:2]),
    .evl        (cmd_q.evl)
);
