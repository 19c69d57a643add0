# ============================================================================
# sta_port_slacks.tcl : Worst setup slack through each port of a block
# ============================================================================
# Sourced after the design is linked and constrained. Writes one line per
# port bit: "from PORT SLACK" for an input and "to PORT SLACK" for an output,
# with "none" where no constrained path passes the port.

proc write_port_slacks {file_name} {
  set clock_ports [get_ports -quiet {clk clk_i}]
  set out [open $file_name w]
  foreach port [get_ports *] {
    if {[lsearch -exact $clock_ports $port] >= 0} {
      continue
    }
    set name [get_full_name $port]
    if {[get_property $port direction] eq "input"} {
      set kind from
      set ends [find_timing_paths -from $port -path_delay max]
    } else {
      set kind to
      set ends [find_timing_paths -to $port -path_delay max]
    }
    set slack none
    if {[llength $ends] > 0} {
      set slack [format %.2f [get_property [lindex $ends 0] slack]]
    }
    puts $out "$kind $name $slack"
  }
  close $out
}
