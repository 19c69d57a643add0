`verilator_config
// ============================================================================
// lint.vlt : Verilator waivers for the shipped builds
// ============================================================================

// The package holds constants for the register header and the testbench
// that no unit reads
lint_off -rule UNUSEDPARAM -file "*rtl/common/jv_pkg.sv"

// The response packet length is read by the link checker and the router
// proof, and the router itself tells a long packet by its head
lint_off -rule UNUSEDPARAM -file "*rtl/router/jv_router_pkg.sv" -match "*RSP_LONG_FLITS*"

// req_vc reads only the endpoint field of its destination argument
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jv_pkg.sv" -match "*'dst'*"

// vtype, vstart and vl travel at XLEN width; each side reads the defined
// vtype fields and a vstart or vl up to VLMAX only
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jv_vdisp_if.sv" -match "*'vtype'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jv_vdisp_if.sv" -match "*'mem_fault_vstart'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jv_vdisp_if.sv" -match "*'mem_new_vl'*"

// The core reads only the window fields of the tile configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jv_tcfg_if.sv" -match "*'cfg'*"

// Sequencer entries carry every decoded field; each issue path reads only
// the fields of its own group
lint_off -rule UNUSEDSIGNAL -file "*rtl/vseq/jv_vseq_sb.sv" -match "*'entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vseq/jv_vseq_arith.sv" -match "*'instr_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vseq/jv_vseq_mem.sv" -match "*'xi'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vseq/jv_vseq_mem.sv" -match "*'mi'*"

// The lanes' external VRF reads are combinational and need no enable
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jv_vrf_if.sv" -match "*'rd_en'*"
