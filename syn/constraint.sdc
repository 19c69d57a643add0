# ============================================================================
# constraint.sdc : One 400 MHz clock, bounded port delays
# ============================================================================
# ASAP7 times are in picoseconds

set clock_port   [lindex [get_ports -quiet {clk clk_i}] 0]
set period       2500
set uncertainty  50
set io_max_delay 1000
set io_min_delay 50
set eject_delay  250
set part_delay   500

# ============================================================================
# Clocks
# ============================================================================
create_clock -name core_clk -period $period $clock_port
set_clock_uncertainty $uncertainty [get_clocks core_clk]

# port_clk carries no delay in this file. syn/sta_paths.tcl sets the plain
# port budget against it when it re-times selected inputs of a netlist.
create_clock -name port_clk -period $period
set_clock_uncertainty -setup $uncertainty [get_clocks port_clk]

# ============================================================================
# Port reference
# ============================================================================
# Port delays are counted from the clock pin of one ungated flip-flop, so
# they move with the block's own clock tree at each corner once the clock is
# propagated. One latency figure cannot do this, because the tree delay of a
# block differs by about a factor of two between the corners. The first
# flip-flop by name that no clock gate drives is taken. A block without
# flip-flops counts from the clock edge.
proc jv_port_reference {} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend names [get_full_name $pin]
  }
  foreach name [lsort $names] {
    set pin   [get_pins $name]
    set gated 0
    foreach cell [get_fanin -to $pin -flat -only_cells] {
      if {[string match ICG* [get_property $cell ref_name]]} {
        set gated 1
      }
    }
    if {!$gated} {
      return $pin
    }
  }
  return {}
}

set port_clock [list -clock core_clk]
set reference  [jv_port_reference]
if {[llength $reference] > 0} {
  lappend port_clock -reference_pin $reference
}

# ============================================================================
# Port budgets, maximum and minimum
# ============================================================================
# A neighbour's output must arrive at least io_min_delay after the
# reference, which every input assumes. The hold uncertainty of core_clk
# already adds its 50 ps to an output's hold requirement, so the minimum
# output delay is io_min_delay less that, and the margin is counted once,
# at the receiving flip-flop.
set data_inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay  -max $io_max_delay {*}$port_clock $data_inputs
set_input_delay  -min $io_min_delay {*}$port_clock $data_inputs
set_output_delay -max $io_max_delay {*}$port_clock [all_outputs]
set_output_delay -min [expr {$uncertainty - $io_min_delay}] {*}$port_clock [all_outputs]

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
  set_input_delay -max $eject_delay {*}$port_clock $eject_inputs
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
  set_input_delay -max $part_delay {*}$port_clock $part_inputs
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
