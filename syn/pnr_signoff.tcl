# ============================================================================
# pnr_signoff.tcl : Routed nets, cells, slack and port checks per corner
# ============================================================================
# Runs after the flow's final report, with the extracted parasitics loaded.
# The flow's own report gives the worst slack over both corners together,
# so each corner is reported here on its own.

set report_file $::env(REPORTS_DIR)/6_jv_signoff.rpt
set out   [open $report_file w]
set block [ord::get_db_block]

# ============================================================================
# Nets
# ============================================================================
# A net with fewer than two pins needs no wire. Every other signal or clock
# net must carry a routed wire.
set nets     0
set unrouted [list]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $out [format "%-24s %d" nets_connected $nets]
puts $out [format "%-24s %d" nets_unrouted [llength $unrouted]]
foreach name [lrange $unrouted 0 19] {
  puts $out [format "%-24s %s" unrouted_net $name]
}

# ============================================================================
# Cells
# ============================================================================
set physical [find_physical_only_masters]
set cells    0
set macros   0
set fill     0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getName] in $physical} {
    incr fill
  } else {
    incr cells
  }
}
puts $out [format "%-24s %d" cells_logic $cells]
puts $out [format "%-24s %d" cells_macro $macros]
puts $out [format "%-24s %d" cells_physical $fill]

# ============================================================================
# Slack per corner
# ============================================================================
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack $min_max -scene $corner]
    set total [sta::total_negative_slack $min_max -scene $corner]
    puts $out [format "%-24s %.3f" ${check}_ws_$corner $worst]
    puts $out [format "%-24s %.3f" ${check}_tns_$corner $total]
  }
}

# ============================================================================
# Port constraints per corner
# ============================================================================
# An input lacks a delay of one kind when no arrival of that kind and corner
# at the port comes from an input delay. An output lacks one when no check
# of that kind ends at it against an output delay, so a missing hold check
# counts as a missing minimum delay. An output tied to a constant has no
# path to check, so it is counted and named on its own instead. The corner,
# the clock and the input delay of an arrival are read from the text of its
# tag. Should that text change, every input counts as lacking its delays and
# the block fails.
proc input_delay_kinds {port} {
  set kinds {}
  set pin [sta::get_port_pin $port]
  foreach vertex [$pin vertices] {
    foreach rise_fall {rise fall} {
      foreach min_max {min max} {
        set paths [$vertex path_iterator $rise_fall $min_max]
        while {[$paths has_next]} {
          set tag [split [[$paths next] tag]]
          set clock [lindex $tag 3]
          if {"input" in $tag && [llength [get_clocks -quiet $clock]] > 0} {
            lappend kinds "[lindex $tag 1]/$min_max"
          }
        }
        $paths finish
      }
    }
  }
  return $kinds
}

# Corners and kinds found at each input
set data_inputs [all_inputs -no_clocks]
set outputs     [all_outputs]
puts $out [format "%-24s %d" inputs_checked [llength $data_inputs]]
puts $out [format "%-24s %d" outputs_checked [llength $outputs]]

set constant {}
foreach port $outputs {
  if {[sta::pin_sim_logic_value [sta::get_port_pin $port]] in {0 1}} {
    dict set constant [get_full_name $port] 1
  }
}
puts $out [format "%-24s %d" outputs_constant [dict size $constant]]
foreach name [lrange [dict keys $constant] 0 19] {
  puts $out [format "%-24s %s" constant_port $name]
}

set found {}
foreach port $data_inputs {
  foreach kind [input_delay_kinds $port] {
    dict set found $kind [get_full_name $port] 1
  }
}
foreach corner $::env(CORNERS) {
  foreach min_max {min max} {
    set kind $corner/$min_max
    set missing {}
    foreach port $data_inputs {
      if {![dict exists $found $kind [get_full_name $port]]} {
        lappend missing [get_full_name $port]
      }
    }
    puts $out [format "%-24s %d" inputs_no_${min_max}_$corner [llength $missing]]
    foreach name [lrange $missing 0 9] {
      puts $out [format "%-24s %s" unchecked_port $kind:$name]
    }

    set checked {}
    set path_ends [find_timing_paths -path_delay $min_max -to $outputs -corner $corner \
                     -group_path_count 1000000 -endpoint_path_count 1]
    foreach path_end $path_ends {
      if {[$path_end is_output_delay]} {
        dict set checked [get_full_name [$path_end pin]] 1
      }
    }
    set missing {}
    foreach port $outputs {
      set name [get_full_name $port]
      if {![dict exists $checked $name] && ![dict exists $constant $name]} {
        lappend missing $name
      }
    }
    puts $out [format "%-24s %d" outputs_no_${min_max}_$corner [llength $missing]]
    foreach name [lrange $missing 0 9] {
      puts $out [format "%-24s %s" unchecked_port $kind:$name]
    }
  }
}
close $out
puts "Corner report: $report_file"
