// ============================================================================
// jv_vmem_if.sv : Sequencer to vector load-store unit
// ============================================================================

interface jv_vmem_if;

  // Memory instructions in program order
  logic                           cmd_valid;
  logic                           cmd_ready;
  jv_vec_pkg::vmem_cmd_t          cmd;

  // Register access grants. The unit names the instruction and the register
  // it wants to touch, and the grant comes from a flip-flop in the sequencer
  // in the next cycle. A register free of older accesses stays free, so the
  // grant still holds when the access takes place.
  // Load data write. A write that is not granted is named again in the
  // cycle its grant is missing. lw_light marks a unit-stride load that the
  // sequencer no longer tracks, whose writes are granted without a check.
  // The lanes take a granted write one cycle after the grant.
  logic                           lw_req;
  logic [jv_vec_pkg::VID_W-1:0]   lw_id;
  logic [jv_vec_pkg::VREG_W-1:0]  lw_reg;
  logic                           lw_gnt;
  logic                           lw_light;
  // Store data read, named and granted as the load write is. The sequencer
  // keeps its own copy of the name, and sr_gnt is a plain flip-flop for the
  // read named in the cycle before. A refused read is asked again from that
  // copy while sr_req stays high. The unit drops sr_req for one cycle to
  // withdraw a refused read, so that a store read waiting on an older load
  // never blocks that load's merge read. The lanes read the register in the
  // cycle of sr_gnt.
  logic                           sr_req;
  logic [jv_vec_pkg::VID_W-1:0]   sr_id;
  logic [jv_vec_pkg::VREG_W-1:0]  sr_reg;
  logic                           sr_gnt;
  // Index read, loads and stores. The lanes read every named register in
  // the cycle of ix_gnt, and the unit keeps the data only when granted.
  logic                           ix_req;
  logic [jv_vec_pkg::VID_W-1:0]   ix_id;
  logic [jv_vec_pkg::VREG_W-1:0]  ix_reg;
  logic                           ix_gnt;

  // Destination registers of sent unit-stride loads that are complete
  logic [jv_vec_pkg::N_VREGS-1:0] wr_rel;

  // Instruction finished with the VRF: every load element written, every
  // store element read. Pulses once per instruction in program order.
  logic                           done_valid;
  logic [jv_vec_pkg::VID_W-1:0]   done_id;

  // Check result of an instruction dispatched without range_ok, in program
  // order: every element passed, or the first faulting element, or a
  // fault-only-first trim of vl
  logic                           chk_valid;
  logic                           chk_fault;
  logic                           chk_trim;
  logic [jv_vec_pkg::VL_W-1:0]    chk_vstart;
  logic [63:0]                    chk_addr;
  logic [4:0]                     chk_cause;

  // Ordering, throttle and idle state
  logic                           ld_unsent;
  logic                           st_unsent;
  logic                           below_limit;
  logic                           idle;

  // Error on an access whose instruction has retired
  logic                           bus_err;
  logic                           bus_err_store;
  logic                           bus_err_more;
  logic [63:0]                    bus_err_addr;

  modport seq(output cmd_valid, output cmd, input cmd_ready,
              input lw_req, input lw_id, input lw_reg, input lw_light, output lw_gnt,
              input sr_req, input sr_id, input sr_reg, output sr_gnt,
              input ix_req, input ix_id, input ix_reg, output ix_gnt,
              input wr_rel, input done_valid, input done_id,
              input chk_valid, input chk_fault, input chk_trim, input chk_vstart,
              input chk_addr, input chk_cause,
              input ld_unsent, input st_unsent, input below_limit, input idle,
              input bus_err, input bus_err_store, input bus_err_more, input bus_err_addr);

  modport lsu(input cmd_valid, input cmd, output cmd_ready,
              output lw_req, output lw_id, output lw_reg, output lw_light, input lw_gnt,
              output sr_req, output sr_id, output sr_reg, input sr_gnt,
              output ix_req, output ix_id, output ix_reg, input ix_gnt,
              output wr_rel, output done_valid, output done_id,
              output chk_valid, output chk_fault, output chk_trim, output chk_vstart,
              output chk_addr, output chk_cause,
              output ld_unsent, output st_unsent, output below_limit, output idle,
              output bus_err, output bus_err_store, output bus_err_more, output bus_err_addr);

  modport mon(input cmd_valid, input cmd, input cmd_ready,
              input lw_req, input lw_id, input lw_reg, input lw_light, input lw_gnt,
              input sr_req, input sr_id, input sr_reg, input sr_gnt,
              input ix_req, input ix_id, input ix_reg, input ix_gnt,
              input wr_rel, input done_valid, input done_id,
              input chk_valid, input chk_fault, input chk_trim, input chk_vstart,
              input chk_addr, input chk_cause,
              input ld_unsent, input st_unsent, input below_limit, input idle,
              input bus_err, input bus_err_store, input bus_err_more, input bus_err_addr);

endinterface
