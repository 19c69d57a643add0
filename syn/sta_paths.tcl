# ============================================================================
# sta_paths.tcl : Failing endpoints and selected paths of a netlist
# ============================================================================
# Run as: TOP=jv_vlsu RESULTS=<flow results folder> sta -exit syn/sta_paths.tcl
# FROM lists port patterns whose worst path is reported twice, under the
# constraint file and again with the 1,000 ps input budget of a port. PATHS
# gives the number of worst endpoints listed in each path group whatever
# their slack, followed by the worst path of each group.
# MODELS lists the Liberty models that bind the unit boxes of a tile.
# THROUGH and MACROS are described with their reports below.

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# ============================================================================
# Slow corner and netlist
# ============================================================================
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
read_liberty $lib_dir/fakeram7_256x256.lib
read_liberty $lib_dir/fakeram7_64x256.lib
read_liberty $lib_dir/fakeram7_128x64.lib
read_liberty $lib_dir/fakeregfile_64x64.lib
if {[info exists ::env(MODELS)]} {
  foreach model $::env(MODELS) {
    read_liberty $model
  }
}
read_verilog $::env(RESULTS)/1_2_yosys.v
link_design $::env(TOP)
read_sdc $::env(RESULTS)/1_synth.sdc

# ============================================================================
# Failing endpoints
# ============================================================================
report_worst_slack -max
report_wns
report_tns
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 \
  -format end -slack_max 0

# ============================================================================
# Worst endpoints
# ============================================================================
# Each list covers every path group, so that no clock of the constraint file
# is left out, whichever clock captures the outputs.
if {[info exists ::env(PATHS)] && $::env(PATHS) ne ""} {
  report_checks -path_delay max -group_path_count $::env(PATHS) -endpoint_path_count 1 \
    -format end
  report_checks -path_delay max -digits 0
}

# ============================================================================
# Paths from selected ports
# ============================================================================
if {[info exists ::env(FROM)] && $::env(FROM) ne ""} {
  set from_ports [delete_from_list [get_ports $::env(FROM)] [all_outputs]]
  report_checks -path_delay max -from $from_ports
  set_input_delay -max 1000 -clock port_clk $from_ports
  report_checks -path_delay max -from $from_ports
}

# ============================================================================
# Paths through selected pins
# ============================================================================
# THROUGH lists pin patterns and reports the worst path through each. An
# entry of several patterns joined by commas reports the worst path through
# all of them in that order, such as a path that enters a unit cell and
# leaves it again.
if {[info exists ::env(THROUGH)] && $::env(THROUGH) ne ""} {
  foreach entry $::env(THROUGH) {
    set through {}
    foreach pattern [split $entry ,] {
      lappend through -through [get_pins $pattern]
    }
    report_checks -path_delay max {*}$through -digits 0
  }
}

# ============================================================================
# Paths into macro pins
# ============================================================================
# MACROS reports the worst path to any input pin of a macro, the worst path
# from rst_ni to one and the worst path from a macro output.
if {[info exists ::env(MACROS)] && $::env(MACROS) ne ""} {
  set macro_pins [get_pins -hierarchical *u_macro/*_in*]
  report_checks -path_delay max -to $macro_pins -digits 0
  report_checks -path_delay max -from [get_ports rst_ni] -to $macro_pins -digits 0
  report_checks -path_delay max -from [get_cells -hierarchical *u_macro] -digits 0
}
