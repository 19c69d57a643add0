#!/usr/bin/env bash
# ============================================================================
# gls.sh : Gate-level reset check of one synthesized unit
# ============================================================================
# Usage: syn/gls.sh TOP NETLIST BUILD_DIR [RESET_CYCLES]
set -uo pipefail

top=$1
netlist=$2
build=$(realpath -m "$3")
cycles=${4:-2}
root=$(cd "$(dirname "$0")/.." && pwd)

# A unit synthesized inside its parent keeps the instance path in its module
# name (jv_vlane$jv_vec.g_lane[0].u_lane). It is renamed to the plain module
# name, which the testbench can instantiate.
module=$top
top=${top%%\$*}
rename=""
[[ $module != "$top" ]] && rename="rename $module $top"

fail() {
  echo "gls $top: FAIL, $*"
  exit 1
}

for tool in yosys iverilog vvp python3; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
[[ -s $netlist ]] || fail "no netlist at $netlist"

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
models=$(ls "$cells"/*RVT*.v 2> /dev/null | grep -v _SEQ_)
[[ -n $models ]] || fail "no cell models in $cells"
seq_model=$(ls "$cells"/*SEQ_RVT*.v | head -1)

mkdir -p "$build"

# Flat netlist, every cell resolved against the libraries
liberty=""
for lib in "$libs"/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* "$libs"/fakeram7_*.lib "$libs"/fakeregfile_*.lib; do
  liberty+="read_liberty -lib $lib; "
done
yosys -q -l "$build/flatten.log" -p "
  $liberty
  read_verilog $netlist
  hierarchy -check -top $module
  $rename
  setattr -mod -unset keep_hierarchy
  flatten
  hierarchy -check -top $top
  write_verilog -noattr $build/flat.v
" > /dev/null || fail "yosys could not flatten the netlist, see $build/flatten.log"

python3 "$root/syn/gls_bench.py" "$top" "$build/flat.v" "$seq_model" "$build" "$cycles" \
  || exit 1

# The flip-flop model comes from gls_macros.v in place of the platform's
iverilog -g2012 -o "$build/gls.vvp" -s gls_tb \
  $models "$cells/empty.v" "$root/syn/gls_macros.v" \
  "$build/netlist.v" "$build/gls_tb.v" > "$build/compile.log" 2>&1 \
  || fail "iverilog could not compile, see $build/compile.log"

rm -f "$build"/unknown*.txt "$build"/lost*.txt
vvp -n "$build/gls.vvp" > "$build/sim.log" 2>&1
status=$?

# Reset flip-flops unknown after reset or later, by register
for list in unknown lost; do
  [[ -s $build/$list.txt ]] || continue
  awk 'NR == FNR { name[$1] = $2; next }
       { register = name[$1]; sub(/\$_[A-Z0-9_]+_$/, "", register);
         sub(/\[[0-9]+\]$/, "", register); sub(/^\\/, "", register);
         bits[register]++; if (!(register in first) || $2 < first[register]) first[register] = $2 }
       END { for (register in bits) printf "%6d %3d %s\n", bits[register], first[register], register }' \
    "$build/flops.txt" "$build/$list.txt" | sort -k1,1nr -k3 > "$build/${list}_registers.txt"
  echo "$list reset flip-flops by register, bits and first idle cycle ($build/${list}_registers.txt):"
  head -20 "$build/${list}_registers.txt"
done
awk 'NR == FNR { name[$1] = $2; next }
     /^gls |\$finish called/ { next }
     { for (i = 1; i <= NF; i++) if ($i in name) $i = name[$i]; print }' \
  "$build/flops.txt" "$build/sim.log"
result=$(grep "^gls $top: \(PASS\|FAIL\)" "$build/sim.log")
[[ -n $result ]] || fail "simulation ended without a result (status $status), see $build/sim.log"
echo "$result"
[[ $status -eq 0 && $result == "gls $top: PASS"* ]]
