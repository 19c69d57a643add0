# ============================================================================
# lane_model.tcl : Timing and Liberty model of one vector lane
# ============================================================================
# Run by syn/lane_model.sh. SIDE=netlist times the lane netlist and writes
# its model, SIDE=model times the model inside a wrapper of the same ports.

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set build $::env(BUILD)

foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
foreach lib [glob $lib_dir/fakeram7_*.lib] {
  read_liberty $lib
}
source $::env(JV_ROOT)/syn/sta_port_slacks.tcl

if {$::env(SIDE) eq "netlist"} {
  read_verilog $build/jv_vlane.v
  link_design jv_vlane
} else {
  read_liberty $build/jv_vlane.lib
  read_verilog $build/jv_vlane_check.v
  link_design jv_vlane_check
}
read_sdc $::env(JV_ROOT)/syn/constraint.sdc

# ============================================================================
# Lane under the port budgets
# ============================================================================
report_wns
report_tns
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -digits 0

# ============================================================================
# Ports and model
# ============================================================================
write_port_slacks $build/slacks_$::env(SIDE).txt
if {$::env(SIDE) eq "netlist"} {
  write_timing_model -library_name jv_vlane_model -cell_name jv_vlane $build/jv_vlane.lib
}
