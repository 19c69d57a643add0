#!/usr/bin/env bash
# ============================================================================
# write_model.sh : Liberty model of a synthesized unit, checked per port
# ============================================================================
# Usage: syn/write_model.sh RESULTS_DIR MODULE UNIT OUT_DIR
# MODULE is the unit's module in the netlist, UNIT the cell name of the model.
set -euo pipefail

results=$(realpath "$1")
module=$2
unit=$3
out=$(realpath -m "$4")
mkdir -p "$out"

# The timer cannot link a module whose name holds brackets
python3 - "$results/1_2_yosys.v" "$module" "$unit" "$out/$unit.v" <<'PY'
import sys
netlist, module, unit, target = sys.argv[1:5]
text = open(netlist).read()
if module != unit:
    name = "\\" + module + " "
    if name not in text:
        sys.exit(f"write_model.sh: module {module} not in {netlist}")
    text = text.replace(name, unit + " ")
open(target, "w").write(text)
PY

# Unit netlist, then the model in a wrapper with the same ports
export OUT=$out UNIT=$unit JV_ROOT=$(pwd)
SIDE=netlist sta -no_init -exit syn/unit_model.tcl > "$out/${unit}_timing.txt"
syn/model_check.py wrapper "$out/$unit.v" "$unit" "$unit" "$out/${unit}_check.v"
SIDE=model sta -no_init -exit syn/unit_model.tcl > "$out/${unit}_model_timing.txt"

# Every port must see the same worst slack through the model as through
# the netlist, within 1 ps
syn/model_check.py compare "$out/${unit}_slacks_netlist.txt" "$out/${unit}_slacks_model.txt" \
  | tee "$out/${unit}_check.txt"

# Planted fault
# A copy of the model with 100 ps more setup at one input bit must fail
# the same compare on that bit alone, or the check proves nothing.
port=$(syn/model_check.py plant "$out/$unit.lib" "$out/${unit}_slacks_netlist.txt" 100 \
  "$out/${unit}_planted.lib")
SIDE=planted sta -no_init -exit syn/unit_model.tcl > "$out/${unit}_planted_timing.txt"
syn/model_check.py expect "$out/${unit}_slacks_netlist.txt" "$out/${unit}_slacks_planted.txt" \
  "$port" 100 | tee -a "$out/${unit}_check.txt"
echo "model: $out/$unit.lib"
