#!/usr/bin/env bash
# ============================================================================
# unit_model.sh : Synthesize one unit of the tile and write its model
# ============================================================================
# Usage: syn/unit_model.sh BUILD_DIR UNIT
set -euo pipefail

build=$(realpath -m "$1")
unit=$2
tile_units='jv_core jv_ni jv_tcm jv_vseq jv_vlsu jv_vxlane jv_vlane'

# A unit whose ports in the tile are wider than the defaults of its
# interfaces is synthesized inside its parent, with every other unit left
# empty. The others are the same module alone as in the tile.
case $unit in
  jv_vlane)
    top=jv_vec
    filelist=rtl/jv_array_4x4.f
    boxes='jv_vseq jv_vlsu jv_vxlane jv_vlane:g_lane[1] jv_vlane:g_lane[2] jv_vlane:g_lane[3]'
    module='jv_vlane$jv_vec.g_lane[0].u_lane' ;;
  jv_vlsu | jv_ni | jv_tcm)
    top=jv_tile
    filelist=rtl/jv_array_4x4.f
    boxes=$(tr ' ' '\n' <<< "$tile_units" | grep -vx "$unit" | tr '\n' ' ')
    case $unit in
      jv_vlsu) module='jv_vlsu$jv_tile.u_vec.u_vlsu' ;;
      jv_ni)   module='jv_ni$jv_tile.u_ni' ;;
      jv_tcm)  module='jv_tcm$jv_tile.u_tcm' ;;
    esac ;;
  jv_core)   top=$unit; filelist=rtl/core/core.f;   boxes=''; module=$unit ;;
  jv_vseq)   top=$unit; filelist=rtl/vseq/vseq.f;   boxes=''; module=$unit ;;
  jv_vxlane) top=$unit; filelist=rtl/vlane/vlane.f; boxes=''; module=$unit ;;
  *) echo "unit_model.sh: unknown unit $unit" >&2; exit 2 ;;
esac

# The NI's own logic is below the flow's size limit, so inside the tile it
# would be merged into its parent. It is kept, and the flow then flattens
# every module below it, because keep_hierarchy stops at a kept module.
keep=''
[[ $unit == jv_ni ]] && keep=$unit
BLACKBOXES=$boxes KEEP_MODULES=$keep NETLIST_ONLY=1 syn/run_flow.sh synth "$build/$unit" "$top" "$filelist"

work="$build/$unit/$top"
pattern=$(python3 -c 'import re, sys; print("^" + re.escape(sys.argv[1]) + "$")' "$module")
syn/synth_stat.py "$work/reports/asap7/$top/jv/synth_stat.txt" "$pattern" > "$build/${unit}_cells.txt"
syn/write_model.sh "$work/results/asap7/$top/jv" "$module" "$unit" "$build"
