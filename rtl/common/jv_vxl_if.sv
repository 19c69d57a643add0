// ============================================================================
// jv_vxl_if.sv : Sequencer to cross-lane unit
// ============================================================================

interface jv_vxl_if;

  // One instruction at a time, issued once its sources are complete
  logic                           cmd_valid;
  logic                           cmd_ready;
  jv_vec_pkg::vxl_cmd_t           cmd;

  // Completion, with the scalar result of vmv.x.s, vcpop.m and vfirst.m
  logic                           done_valid;
  logic [jv_vec_pkg::VID_W-1:0]   done_id;
  logic                           xres_valid;
  logic [63:0]                    xres;

  modport seq(output cmd_valid, output cmd, input cmd_ready,
              input done_valid, input done_id, input xres_valid, input xres);

  modport xl(input cmd_valid, input cmd, output cmd_ready,
             output done_valid, output done_id, output xres_valid, output xres);

  modport mon(input cmd_valid, input cmd, input cmd_ready,
              input done_valid, input done_id, input xres_valid, input xres);

endinterface
