// ============================================================================
// jv_vsave_if.sv : Cross-lane unit to lane save slot write
// ============================================================================

interface jv_vsave_if #(
    parameter int unsigned DATA_W = jv_vec_pkg::VLEN
);

  // Data in lane order, taken at the clock edge
  logic              wr_en;
  logic [       1:0] wr_slot;
  logic [DATA_W-1:0] wr_data;

  modport xl(output wr_en, output wr_slot, output wr_data);

  modport lane(input wr_en, input wr_slot, input wr_data);

endinterface
