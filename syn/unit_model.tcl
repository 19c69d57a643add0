# ============================================================================
# unit_model.tcl : Timing and Liberty model of one unit netlist
# ============================================================================
# Run by syn/write_model.sh. SIDE=netlist times the unit netlist and writes
# its model, SIDE=model times the model inside a wrapper of the same ports,
# and SIDE=planted does the same with the model of the planted fault.

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set out $::env(OUT)
set unit $::env(UNIT)

foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
foreach lib [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib] {
  read_liberty $lib
}
source $::env(JV_ROOT)/syn/sta_port_slacks.tcl

if {$::env(SIDE) eq "netlist"} {
  read_verilog $out/$unit.v
  link_design $unit
} elseif {$::env(SIDE) eq "planted"} {
  read_liberty $out/${unit}_planted.lib
  read_verilog $out/${unit}_check.v
  link_design ${unit}_check
} else {
  read_liberty $out/$unit.lib
  read_verilog $out/${unit}_check.v
  link_design ${unit}_check
}
read_sdc $::env(JV_ROOT)/syn/constraint.sdc

# ============================================================================
# Unit under the port budgets
# ============================================================================
report_worst_slack -max
report_wns
report_tns
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -digits 0

# ============================================================================
# Ports and model
# ============================================================================
write_port_slacks $out/${unit}_slacks_$::env(SIDE).txt

# The arcs are taken without the ideal latency of core_clk, because the
# timer adds it again at the clock pin of the model cell. The model is
# renamed into place once complete, so a tile run can wait on it.
if {$::env(SIDE) eq "netlist"} {
  unset_clock_latency [get_clocks core_clk]
  write_timing_model -library_name ${unit}_model -cell_name $unit $out/$unit.lib.part
  file rename -force $out/$unit.lib.part $out/$unit.lib
}
