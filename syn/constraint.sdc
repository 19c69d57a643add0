# ============================================================================
# constraint.sdc : One 400 MHz clock, bounded port delays
# ============================================================================
# ASAP7 times are in picoseconds

set clock_port   [lindex [get_ports -quiet {clk clk_i}] 0]
set period       2500
set uncertainty  50
set tree_latency 215
set io_max_delay 1000
set io_min_delay 50
set eject_delay  250
set part_delay   500

# ============================================================================
# Clocks
# ============================================================================
# Port delays are taken from port_clk, a virtual copy of core_clk whose
# source latency stands for the clock tree of the neighbouring block. The
# 215 ps are the insertion delay that clock tree synthesis gave the flip-flops
# of jv_part_check and jv_sync. The ideal latency of core_clk is the same, so
# ports and flip-flops line up before clock tree synthesis, and the
# propagated clock replaces it afterwards.
create_clock -name core_clk -period $period $clock_port
create_clock -name port_clk -period $period
set_clock_latency $tree_latency [get_clocks core_clk]
set_clock_latency -source $tree_latency [get_clocks port_clk]

# The receiving flip-flop carries the uncertainty of a hold check between
# two blocks, so the virtual clock has it for setup only and the margin is
# not counted twice across a port.
set_clock_uncertainty $uncertainty [get_clocks core_clk]
set_clock_uncertainty -setup $uncertainty [get_clocks port_clk]

# ============================================================================
# Port budgets, maximum and minimum
# ============================================================================
# A neighbour's output must arrive at least io_min_delay after the edge,
# which is the minimum that every input assumes, so outputs take the same
# figure with the opposite sign.
set data_inputs  [delete_from_list [all_inputs] $clock_port]
set_input_delay  -max $io_max_delay -clock port_clk $data_inputs
set_input_delay  -min $io_min_delay -clock port_clk $data_inputs
set_output_delay -max $io_max_delay -clock port_clk [all_outputs]
set_output_delay -min [expr {-$io_min_delay}] -clock port_clk [all_outputs]

# ============================================================================
# Exception: router ejection links into the mesh stop
# ============================================================================
# The ejection links of jv_mesh_stop stay inside the node and are driven
# straight from the output flip-flops of jv_router, so they get 250 ps for
# the clock to output delay and the wire instead of the 1,000 ps of a port.
# The whole path is timed without port budgets in the jv_node run.
set eject_inputs [get_ports -quiet {req_eject_i.* rsp_eject_i.*}]
if {[llength $eject_inputs] > 0} {
  set eject_inputs [delete_from_list $eject_inputs [all_outputs]]
  set_input_delay -max $eject_delay -clock port_clk $eject_inputs
}

# ============================================================================
# Exception: partition table into the system port
# ============================================================================
# ctrl.part of jv_sys_port is driven straight from the part_q flip-flops of
# the partition controller, with no logic between them. It gets 500 ps for
# the clock to output delay and the buffered wire across the array top
# instead of the 1,000 ps of a port. The minimum delay stays at 50 ps.
set part_inputs [get_ports -quiet {ctrl.part*}]
if {[llength $part_inputs] > 0} {
  set part_inputs [delete_from_list $part_inputs [all_outputs]]
  set_input_delay -max $part_delay -clock port_clk $part_inputs
}

# ============================================================================
# Exception: position straps
# ============================================================================
# The node straps are tied to constants at the array top, so no path starts
# at them. A node or a router synthesized alone sees them as plain inputs.
set strap_inputs [get_ports -quiet {x_i* y_i* node_i*}]
if {[llength $strap_inputs] > 0} {
  set_false_path -from $strap_inputs
}
