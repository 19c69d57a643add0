#!/usr/bin/env bash
# ============================================================================
# lane_model.sh : Synthesize one lane and write its Liberty model
# ============================================================================
# Usage: syn/lane_model.sh BUILD_DIR
set -euo pipefail

build=$(realpath -m "$1")
mkdir -p "$build"

# A lane on its own takes the default width of its interfaces, four times
# that of a lane in the tile, so lane 0 is synthesized inside jv_vec with
# every other unit and lane left empty.
boxes='jv_vseq jv_vlsu jv_vxlane'
for lane in 1 2 3; do
  boxes+=" jv_vlane:g_lane[$lane]"
done
BLACKBOXES=$boxes syn/run_flow.sh synth "$build" jv_vec rtl/jv_array_4x4.f

results="$build/jv_vec/results/asap7/jv_vec/jv"
reports="$build/jv_vec/reports/asap7/jv_vec/jv"
syn/synth_stat.py "$reports/synth_stat.txt" '^jv_vlane\$jv_vec' > "$build/lane_cells.txt"

# The timer cannot link a module whose name holds brackets
sed 's/\\jv_vlane\$jv_vec\.g_lane\[0\]\.u_lane /jv_vlane /' \
  "$results/1_2_yosys.v" > "$build/jv_vlane.v"

# Lane netlist, then the model in a wrapper with the same ports
export BUILD=$build JV_ROOT=$(pwd)
SIDE=netlist sta -no_init -exit syn/lane_model.tcl > "$build/lane_timing.txt"
syn/model_check.py wrapper "$build/jv_vlane.v" jv_vlane jv_vlane "$build/jv_vlane_check.v"
SIDE=model sta -no_init -exit syn/lane_model.tcl > "$build/model_timing.txt"

# Every port must see the same worst slack through the model as through
# the netlist, within 1 ps
syn/model_check.py compare "$build/slacks_netlist.txt" "$build/slacks_model.txt" \
  | tee "$build/model_check.txt"
echo "model: $build/jv_vlane.lib"
