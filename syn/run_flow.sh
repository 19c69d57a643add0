#!/usr/bin/env bash
# ============================================================================
# run_flow.sh : Run the OpenROAD flow on one block
# ============================================================================
# Usage: syn/run_flow.sh synth|pnr|report|sources BUILD_DIR [TOP FILELIST [PARAMS]]
# Without TOP the whole 4x4 array is synthesized (synth) or the 2x2 array
# laid out (pnr). PARAMS is a Tcl dict such as "MESH_COLS 2 MESH_ROWS 2".
# NUM_CORES (default 2) sets the threads of one run. BLACKBOXES names
# modules that are left as empty boxes, for the levels of the array.
# MODELS lists Liberty models written by syn/unit_model.sh. Each module so
# named is left empty and stands in as that cell at timing. NETLIST_ONLY=1 ends a synth
# step at the netlist, as for a level, without the flow's database and
# report steps. The sources step lists the files that the block reads, from
# slang, and the flow files that every run reads. The report step repeats
# the final report of a finished layout and prints its sign-off row.
set -euo pipefail

step=$1
build=$(realpath -m "$2")
top=${3:-jv_array}
filelist=${4:-rtl/jv_array_4x4.f}
params=${5:-}

if [[ $step == pnr && -z ${3:-} ]]; then
  filelist=rtl/jv_array_2x2.f
fi

root=$(pwd)
work="$build/$top"
results="$work/results/asap7/$top/jv"
reports="$work/reports/asap7/$top/jv"

# Units as Liberty cells
models=""
shared=""
for model in ${MODELS:-}; do
  models+="$(realpath -m "$model") "
  shared+="$(basename "$model" .lib) "
done
[[ -n $shared ]] && BLACKBOXES="${BLACKBOXES:-} $shared"

# A box has no LEF view, so the database step cannot run on a level. It
# stops at the netlist, which is timed by syn/sta_paths.tcl instead.
netlist_only=${NETLIST_ONLY:-}
[[ -n ${BLACKBOXES:-} ]] && netlist_only=1
case $step in
  synth) targets="synth synth-report" ;;
  pnr)   targets="finish" ;;
  report) targets="do-6_report" ;;
  sources) ;;
  *)     echo "run_flow.sh: unknown step $step" >&2; exit 2 ;;
esac
if [[ $step == synth && -n $netlist_only ]]; then
  targets="$results/1_2_yosys.v"
fi

# Sources in file list order, -G options become top parameters
expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    line=${line%%#*}
    line=${line%%//*}
    [[ -z ${line// /} ]] && continue
    case $line in
      -f\ *) expand "${line#-f }" ;;
      -G*)   line=${line#-G}; echo "param ${line%%=*} ${line#*=}" ;;
      -*)    ;;
      *)     echo "file $(realpath "$line")" ;;
    esac
  done < "$1"
}

# Unit file lists leave out the common cells, so common.f always goes first
entries=$(expand rtl/common/common.f; expand "$filelist")
sources=$(awk '$1 == "file" && !seen[$2]++ { print $2 }' <<< "$entries" | tr '\n' ' ')
params="$(awk '$1 == "param" { printf "%s %s ", $2, $3 }' <<< "$entries")$params"

if [[ $step == sources ]]; then
  deps=$(mktemp)
  overrides=$(awk '{ for (i = 1; i < NF; i += 2) printf "-G %s=%s ", $i, $(i + 1) }' <<< "$params")
  slang -q -D JV_ASAP7 -D SYNTHESIS --compat=vcs --allow-toplevel-iface-ports --top "$top" $overrides \
    syn/stubs/asap7_macros.v $sources --Mmodule "$deps" --depfile-trim
  realpath --relative-to="$root" $(cat "$deps") | grep -v '^syn/stubs/asap7_macros.v$'
  rm -f "$deps"
  printf '%s\n' syn/config.mk syn/constraint.sdc syn/run_flow.sh syn/blackbox.tcl
  exit 0
fi

mkdir -p "$work"

# Tree of the layout, for its sign-off row
if [[ $step == pnr ]]; then
  state=$(git diff --quiet HEAD -- rtl syn && echo clean || echo modified)
  echo "$(git rev-parse HEAD) $state" > "$work/commit.txt"
fi

make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  FLOW_VARIANT=jv \
  WORK_HOME="$work" \
  JV_ROOT="$root" \
  JV_TOP="$top" \
  JV_SOURCES="$sources" \
  JV_PARAMS="$params" \
  JV_BLACKBOXES="${BLACKBOXES:-}" \
  JV_SHARED_BOXES="$shared" \
  JV_KEEP_MODULES="${KEEP_MODULES:-}" \
  NUM_CORES="${NUM_CORES:-2}" \
  $targets

if [[ $step == pnr || $step == report ]]; then
  syn/pnr_report.py "$work"
  exit
fi

echo "cells:  $reports/synth_stat.txt"
if [[ $step == synth && -n $netlist_only ]]; then
  TOP=$top RESULTS=$results MODELS=$models PATHS=10 \
    sta -no_init -exit syn/sta_paths.tcl > "$reports/sta_paths.txt"
  echo "timing: $reports/sta_paths.txt"
elif [[ $step == synth ]]; then
  echo "timing: $reports/1_Post_synthesis.rpt"
fi
exit 0
