# ============================================================================
# blackbox.tcl : Empty the modules named in JV_BLACKBOXES
# ============================================================================
# slang refuses to black-box a module with interface ports, so such a module
# is elaborated in full and emptied here, after its ports have been split.
# Elaborated copies carry a suffix from the first "$". The flow's
# keep_hierarchy stops on a box without a gate cost, so each box gets zero.

yosys -import

set wanted [expr {[info exists ::env(JV_BLACKBOXES)] ? $::env(JV_BLACKBOXES) : ""}]

if {[llength $wanted] > 0} {
  foreach module [tee -q -s result.string select -list-mod *] {
    set base [lindex [split [string trimleft $module \\] \$] 0]
    if {[lsearch -exact $wanted $base] >= 0} {
      puts "blackbox.tcl: emptying $module"
      blackbox =$module
      rtlil::set_attr -mod -uint $module gate_cost_equivalent 0
    }
  }
  hierarchy -top $::env(DESIGN_NAME)
}
