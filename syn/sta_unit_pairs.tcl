# ============================================================================
# sta_unit_pairs.tcl : Worst path between each pair of units, as JSON
# ============================================================================
# Run as: TOP=jv_tile RESULTS=<flow results folder> OUT=pairs.json
#         UNITS="u_core u_ni ..." sta -exit syn/sta_unit_pairs.tcl
# A unit is an instance name prefix. Registers outside every unit form the
# unit "top", and the ports form "ports".

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# ============================================================================
# Slow corner and netlist
# ============================================================================
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
foreach lib [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib] {
  read_liberty $lib
}
if {[info exists ::env(MODELS)]} {
  foreach model $::env(MODELS) {
    read_liberty $model
  }
}
read_verilog $::env(RESULTS)/1_2_yosys.v
link_design $::env(TOP)
read_sdc $::env(RESULTS)/1_synth.sdc

# ============================================================================
# Registers by unit
# ============================================================================
set units [concat $::env(UNITS) top]
foreach unit $units {
  set members($unit) {}
}
foreach cell [all_registers] {
  set name [get_full_name $cell]
  set owner top
  foreach unit $::env(UNITS) {
    if {[string first "$unit/" $name] == 0 || [string first "$unit." $name] == 0} {
      set owner $unit
      break
    }
  }
  lappend members($owner) $cell
}
set members(ports) {}
lappend units ports
foreach unit $units {
  puts "unit $unit: [llength $members($unit)] registers"
}

# ============================================================================
# Worst path of each pair
# ============================================================================
set out [open $::env(OUT) w]
puts $out "{\"checks\": \["
set first 1
foreach from $units {
  foreach to $units {
    if {$from eq "ports" && $to eq "ports"} {
      continue
    }
    set from_set [expr {$from eq "ports" ? [all_inputs] : $members($from)}]
    set to_set [expr {$to eq "ports" ? [all_outputs] : $members($to)}]
    if {[llength $from_set] == 0 || [llength $to_set] == 0} {
      continue
    }
    sta::redirect_string_begin
    report_checks -path_delay max -from $from_set -to $to_set -format json
    set text [sta::redirect_string_end]
    if {[string first "\"startpoint\"" $text] < 0} {
      continue
    }
    set check [string trim [string range $text [expr {[string first "\[" $text] + 1}] \
      [expr {[string last "\]" $text] - 1}]]]
    if {!$first} {
      puts $out ","
    }
    puts -nonewline $out $check
    set first 0
  }
}
puts $out "\n\]\}"
close $out
