# ============================================================================
# sta_worst.tcl : Worst path of each endpoint of a netlist, as JSON
# ============================================================================
# Run as: TOP=jv_tile RESULTS=<flow results folder> COUNT=2000 OUT=paths.json
#         sta -exit syn/sta_worst.tcl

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
# Worst endpoints
# ============================================================================
report_wns
report_tns
report_checks -path_delay max -group_path_count $::env(COUNT) -endpoint_path_count 1 \
  -format json > $::env(OUT)
