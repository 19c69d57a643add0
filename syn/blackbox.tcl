# ============================================================================
# blackbox.tcl : Empty the modules named in JV_BLACKBOXES
# ============================================================================
# slang refuses to black-box a module with interface ports, so such a module
# is elaborated in full and emptied here, after its ports have been split.
# Elaborated copies carry a suffix from the first "$", the path of their
# instance. MODULE:TEXT empties only the copies whose path contains TEXT
# (make would expand a "$" in the list). The flow's keep_hierarchy stops on a
# box without a gate cost, so each box gets zero.

yosys -import

set wanted [expr {[info exists ::env(JV_BLACKBOXES)] ? $::env(JV_BLACKBOXES) : ""}]
set shared [expr {[info exists ::env(JV_SHARED_BOXES)] ? $::env(JV_SHARED_BOXES) : ""}]
set keep [expr {[info exists ::env(JV_KEEP_MODULES)] ? $::env(JV_KEEP_MODULES) : ""}]

# Select patterns treat brackets as a character set
proc module_pattern {module} {
  return "=[string map {\[ ? \] ?} $module]"
}

# Kept modules
# A unit synthesized inside its parent keeps its own netlist even where its
# own logic is below the flow's size limit, so that its model can be cut out.
foreach module [tee -q -s result.string select -list-mod *] {
  set module [string trimleft $module \\]
  if {[lindex [split $module \$] 0] in $keep} {
    puts "blackbox.tcl: keeping $module"
    yosys setattr -mod -set keep_hierarchy 1 [module_pattern $module]
  }
}

if {[llength $wanted] > 0} {
  set emptied [dict create]
  set ports [dict create]
  foreach module [tee -q -s result.string select -list-mod *] {
    set module [string trimleft $module \\]
    set base [lindex [split $module \$] 0]
    set path [string range $module [string length $base] end]
    set empty [expr {[lsearch -exact $wanted $base] >= 0}]
    foreach entry $wanted {
      set parts [split $entry :]
      if {[llength $parts] == 2 && [lindex $parts 0] eq $base
          && [string first [lindex $parts 1] $path] >= 0} {
        set empty 1
      }
    }
    if {$empty} {
      puts "blackbox.tcl: emptying $module"
      set list [tee -q -s result.string portlist [module_pattern $module]]
      dict set ports $module [string range $list [string first \n $list] end]
      blackbox [module_pattern $module]
      rtlil::set_attr -mod -uint $module gate_cost_equivalent 0
      dict lappend emptied $base $module
    }
  }

  # One box per module name
  # The copies of a module named in JV_SHARED_BOXES become a single box under
  # the plain module name, so that a Liberty model of that name (MODELS
  # in syn/run_flow.sh) binds to every instance. The timer cannot bind a
  # cell whose name holds brackets, which every elaborated copy of a
  # generate block instance has.
  dict for {base copies} $emptied {
    if {$base ni $shared} {
      continue
    }
    set lists [lmap module $copies {dict get $ports $module}]
    if {[llength [lsort -unique $lists]] != 1} {
      error "blackbox.tcl: copies of $base differ in their ports"
    }
    foreach module $copies {
      yosys chtype -map $module $base
    }
    yosys rename [lindex $copies 0] $base
    foreach module [lrange $copies 1 end] {
      yosys delete [module_pattern $module]
    }
    puts "blackbox.tcl: [llength $copies] copies of $base share one box"
  }
  hierarchy -top $::env(DESIGN_NAME)
}
