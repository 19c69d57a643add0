// ============================================================================
// jv_vdisp_if.sv : Core to vector unit dispatch and completion
// ============================================================================

interface jv_vdisp_if;

  localparam int unsigned N_PMP = 8;

  // Dispatch from the core's W stage
  logic                          valid;
  logic                          ready;
  logic [31:0]                   instr;
  logic [jv_pkg::XLEN-1:0]       pc;
  logic [jv_pkg::XLEN-1:0]       vtype;
  logic [jv_pkg::XLEN-1:0]       vl;
  logic [jv_pkg::XLEN-1:0]       vstart;
  logic [1:0]                    vxrm;
  logic [jv_pkg::XLEN-1:0]       rs1;
  logic [jv_pkg::XLEN-1:0]       rs2;
  logic                          range_ok;

  // Memory-instruction completion for instructions not retired at dispatch
  logic                          mem_done;
  logic                          mem_fault;
  logic [jv_pkg::XLEN-1:0]       mem_fault_vstart;
  logic [jv_pkg::XLEN-1:0]       mem_fault_addr;
  logic [4:0]                    mem_fault_cause;
  logic                          mem_trim;
  logic [jv_pkg::XLEN-1:0]       mem_new_vl;

  // Scalar results (vmv.x.s, vcpop.m, vfirst.m)
  logic                          xres_valid;
  logic [jv_pkg::XLEN-1:0]       xres;
  logic                          vxsat_set;

  // Ordering and throttle state
  logic                          idle;
  logic                          vload_unsent;
  logic                          vstore_unsent;
  logic                          remote_below_limit;

  // Late errors on retired accesses
  logic                          bus_err;
  logic                          bus_err_store;
  logic                          bus_err_more;
  logic [jv_pkg::XLEN-1:0]       bus_err_addr;

  // PMP state for element checks in the load-store unit
  logic [N_PMP-1:0][7:0]         pmp_cfg;
  logic [N_PMP-1:0][53:0]        pmp_addr;
  logic                          priv_m;

  modport core(output valid, output instr, output pc, output vtype, output vl, output vstart,
               output vxrm, output rs1, output rs2, output range_ok, input ready,
               input mem_done, input mem_fault, input mem_fault_vstart, input mem_fault_addr,
               input mem_fault_cause, input mem_trim, input mem_new_vl, input xres_valid, input xres, input vxsat_set,
               input idle, input vload_unsent, input vstore_unsent, input remote_below_limit,
               input bus_err, input bus_err_store, input bus_err_more, input bus_err_addr,
               output pmp_cfg, output pmp_addr, output priv_m);

  modport vec(input valid, input instr, input pc, input vtype, input vl, input vstart,
              input vxrm, input rs1, input rs2, input range_ok, output ready,
              output mem_done, output mem_fault, output mem_fault_vstart, output mem_fault_addr,
              output mem_fault_cause, output mem_trim, output mem_new_vl, output xres_valid, output xres, output vxsat_set,
              output idle, output vload_unsent, output vstore_unsent, output remote_below_limit,
              output bus_err, output bus_err_store, output bus_err_more, output bus_err_addr,
              input pmp_cfg, input pmp_addr, input priv_m);

endinterface
