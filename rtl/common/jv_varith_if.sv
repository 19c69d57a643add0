// ============================================================================
// jv_varith_if.sv : Sequencer to lane arithmetic issue and write-back
// ============================================================================

interface jv_varith_if;

  // Issue, one element group per cycle, taken when valid and ready
  logic                           valid;
  logic                           ready;
  jv_vec_pkg::lane_uop_t          uop;

  // Write-back of an element group, one cycle per group written
  logic                           wb_valid;
  logic [jv_vec_pkg::VID_W-1:0]   wb_id;
  logic                           wb_last;
  logic                           vxsat;

  modport seq(output valid, output uop, input ready,
              input wb_valid, input wb_id, input wb_last, input vxsat);

  modport lane(input valid, input uop, output ready,
               output wb_valid, output wb_id, output wb_last, output vxsat);

  modport mon(input valid, input uop, input ready,
              input wb_valid, input wb_id, input wb_last, input vxsat);

endinterface
