`verilator_config
// ============================================================================
// coverage.vlt : Coverage collected on the RTL and the checkers only
// ============================================================================

// Testbench and model code is not part of the goal and slows every run
coverage_off -file "dv/top/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/router/*"
coverage_off -file "dv/mesh/*"
coverage_off -file "dv/smem/*"
coverage_off -file "dv/tcm/*"
coverage_off -file "dv/partctrl/*"
coverage_off -file "dv/vlane/*"
coverage_off -file "dv/vlsu/*"
