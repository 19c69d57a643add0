// ============================================================================
// jv_sync_ctrl_if.sv : Partition controller sideband to the sync unit
// ============================================================================

interface jv_sync_ctrl_if;

  // Controller to sync unit
  logic [jv_pkg::MAX_NODES-1:0]                          tile_valid;
  logic [jv_pkg::MAX_NODES-1:0][jv_pkg::PART_W-1:0]      tile_part;
  logic [jv_pkg::MAX_NODES-1:0]                          draining;
  jv_pkg::epoch_t                                        epoch;

  // Sync unit to controller
  jv_pkg::epoch_t                                        ack_epoch;

  modport ctrl(output tile_valid, output tile_part, output draining, output epoch,
               input ack_epoch);

  modport sync(input tile_valid, input tile_part, input draining, input epoch,
               output ack_epoch);

  modport mon(input tile_valid, input tile_part, input draining, input epoch,
              input ack_epoch);

endinterface
