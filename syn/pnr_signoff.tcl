# ============================================================================
# pnr_signoff.tcl : Routed nets, cells and slack per corner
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
close $out
puts "Corner report: $report_file"
