#!/usr/bin/env bash
# ============================================================================
# gls_array.sh : One 2x2 array test with a unit as its netlist
# ============================================================================
# Usage: syn/gls_array.sh UNIT NETLIST TEST BUILD_DIR "PARAMS"
set -uo pipefail

unit=$1
netlist=$2
test=$3
build=$(realpath -m "$4")
params=$5
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

fail() {
  echo "gls-array $unit $test: FAIL, $*"
  exit 1
}

for tool in yosys verilator make python3; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
[[ -s $netlist ]] || fail "no netlist at $netlist"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=$(ls "$cells"/*RVT*.v 2> /dev/null | grep -v _SEQ_)
[[ -n $models ]] || fail "no cell models in $cells"

line=$(grep -E "^top2x2 +$test " dv/tests.list | grep -v known-issue | head -1)
[[ -n $line ]] || fail "no top2x2 test $test in dv/tests.list"
read -r _ _ seed plusargs <<< "$line"

rtl_file=$(grep -lE "^module $unit\b" rtl/*/*.sv | head -1)
[[ -n $rtl_file ]] || fail "no RTL file declares $unit"

mkdir -p "$build"

# ============================================================================
# Netlist under its own name, wrapper with the RTL ports
# ============================================================================
module=$(grep -oE "^module \\\\?$unit\\\$jv_array\.[^ (]+" "$netlist" | head -1 | sed 's/^module \\\?//')
[[ -n $module ]] || fail "no instance of $unit in $netlist"
liberty=""
for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* \
           "$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeram7_*.lib; do
  liberty+="read_liberty -lib $lib; "
done
yosys -q -l "$build/extract.log" -p "
  $liberty
  read_verilog $netlist
  hierarchy -top $module
  rename $module ${unit}_gate
  write_verilog -noattr $build/netlist.v
" > /dev/null || fail "yosys could not take $module out of the netlist, see $build/extract.log"
python3 - "$unit" "$rtl_file" "$build/netlist.v" "$params" > "$build/wrapper.sv" << 'EOF' \
  || fail "no wrapper written"
import re
import sys

unit, rtl_file, netlist, params = sys.argv[1:]
text = open(rtl_file).read()
header = re.search(rf"^module {unit}\b.*?^\);", text, re.S | re.M)
top = re.search(rf"^module {unit}_gate\((.*?)\);", open(netlist).read(), re.S | re.M)
if not header or not top:
    sys.exit(1)
ports = [port.strip().lstrip("\\").strip() for port in top.group(1).split(",")]
values = params.split()
checks = " || ".join(f"{name} != {value}" for name, value in zip(values[::2], values[1::2]))

print(header.group(0))
print()
if checks:
    print("  // The netlist was synthesized for these parameter values alone")
    print(f"  if ({checks}) begin : g_wrong_params")
    print(f"    $error(\"{unit} netlist taken with other parameters\");")
    print("  end")
    print()
print(f"  {unit}_gate u_gate (")
print(",\n".join(f"      .\\{port} ({port})" for port in ports))
print("  );")
print()
print("endmodule")
EOF

# ============================================================================
# Bench sources without the unit RTL and its bound checkers
# ============================================================================
# Checkers bound into the unit read its internal signals, which the netlist
# no longer has, so they are left out. Coverage is left out as well.
binds=$(grep -lE "^bind $unit\b" dv/checkers/*.sv)
python3 - dv/top2x2/bench.f "$rtl_file" $binds > "$build/bench.f" << 'EOF' || fail "no file list"
import sys

bench, drop = sys.argv[1], set(sys.argv[2:])


def expand(path):
    for line in open(path):
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            name = line[3:].strip()
            if name != "dv/coverage/coverage.f":
                yield from expand(name)
        elif line not in drop:
            yield line


for line in expand(bench):
    print(line)
EOF
{
  echo "$cells/empty.v"
  echo "$root/syn/gls_macros.v"
  for model in $models; do echo "$model"; done
  echo "$build/netlist.v"
  echo "$build/wrapper.sv"
} >> "$build/bench.f"

# ============================================================================
# Build and run
# ============================================================================
dv/bin/build_programs "$build/programs" --jobs 2 > "$build/prepare.log" 2>&1 \
  || fail "test programs, see $build/prepare.log"
# The cell models carry a timescale of 1 ns and no delays, the benches none
verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 --unroll-count 4 --unroll-stmts 64 \
  --timescale-override 1ps/1ps \
  --prefix Vsim -Mdir "$build" -o sim -f "$build/bench.f" > "$build/build.log" 2>&1 \
  || fail "verilator, see $build/build.log"
make -C "$build" -f Vsim.mk -j 2 OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 sim >> "$build/build.log" 2>&1 \
  || fail "C++ build, see $build/build.log"

traces=$build/$test.$seed.trace
rm -rf "$traces"
mkdir -p "$traces"
# shellcheck disable=SC2086
"$build/sim" +test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +build_dir="$build" +trace_dir="$traces" $plusargs > "$build/$test.log" 2>&1
status=$?
grep -qx "TEST PASSED" "$build/$test.log" && [[ $status -eq 0 ]] \
  || fail "status $status, see $build/$test.log"
while read -r _ expected actual; do
  dv/bin/compare_trace "$expected" "$actual" >> "$build/$test.log" 2>&1 \
    || fail "trace mismatch, see $build/$test.log"
done < <(grep "^TRACE_COMPARE " "$build/$test.log")
echo "gls-array $unit $test: PASS"
