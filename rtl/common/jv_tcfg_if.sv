// ============================================================================
// jv_tcfg_if.sv : Network interface to core control and configuration
// ============================================================================

interface jv_tcfg_if;

  // Network interface to core
  jv_pkg::part_cfg_t             cfg;
  logic                          stop;
  logic                          start;
  logic [jv_pkg::XLEN-1:0]       start_pc;
  logic                          inval_req;

  // Core to network interface
  logic                          stopped;
  logic                          inval_ack;

  modport ni(output cfg, output stop, output start, output start_pc, output inval_req,
             input stopped, input inval_ack);

  modport core(input cfg, input stop, input start, input start_pc, input inval_req,
               output stopped, output inval_ack);

  modport mon(input cfg, input stop, input start, input start_pc, input inval_req,
              input stopped, input inval_ack);

endinterface
