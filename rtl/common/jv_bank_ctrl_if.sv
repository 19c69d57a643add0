// ============================================================================
// jv_bank_ctrl_if.sv : Partition controller sideband to one bank
// ============================================================================

interface jv_bank_ctrl_if;

  jv_pkg::bank_cfg_t cfg;
  jv_pkg::epoch_t    ack_epoch;

  modport ctrl(output cfg, input ack_epoch);
  modport bank(input cfg, output ack_epoch);
  modport mon(input cfg, input ack_epoch);

endinterface
