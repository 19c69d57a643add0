#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration check of one build or level
# ============================================================================
# Usage: elab.sh FILELIST TOP LOG [NAME=VALUE ...] [--box MODULE ...]
#                [--ports "PORT ..."] [--cones "PORT ..."]
set -euo pipefail

filelist=$1
top=$2
log=$3
shift 3

params=()
boxes=()
ports=""
cones=""
while (( $# )); do
  case $1 in
    --box)   boxes+=("$2"); shift 2 ;;
    --ports) ports=$2; shift 2 ;;
    --cones) cones=$2; shift 2 ;;
    *=*)     params+=("-G $1"); shift ;;
    *)       echo "elab.sh: unknown argument $1"; exit 2 ;;
  esac
done

# Command files nest with -f; sources and -G options are collected in order
expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    line=${line%%#*}
    line=${line%%//*}
    [[ -z ${line// /} ]] && continue
    case $line in
      -f\ *) expand "${line#-f }" ;;
      -G*) echo "$line" ;;
      -*) ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

args="$(expand "$filelist" | tr '\n' ' ') ${params[*]}"

# A port shell has interface ports, which slang will not black-box, so it is
# elaborated and emptied after its ports are split. Elaborated copies carry a
# suffix from the first "$".
empty=""
keep=""
for box in "${boxes[@]}"; do
  keep="--keep-hierarchy"
  empty+="select -assert-min 1 =${box}\$*
  blackbox =${box}\$*
  "
done

# Loops across levels. At the node level no output may depend
# combinationally on an input other than the clock, the reset, the position
# straps and the inputs listed with --ports. At the array level the inputs
# listed with --cones must not depend combinationally on any output of a
# box. Together the two close every loop through a node.
across=""
if [[ -n $ports ]]; then
  allowed="i:clk_i i:rst_ni %u i:x_i %u i:y_i %u"
  for port in ${ports//,/ }; do
    allowed+=" i:$port %u"
  done
  across="select -assert-none o:* %cie* i:* %i $allowed %d"
fi
if [[ -n $cones ]]; then
  for box in "${boxes[@]}"; do
    for port in ${cones//,/ }; do
      across+="
  select -assert-min 1 t:${box}* %x:+[${port}] t:${box}* %d
  select -assert-none t:${box}* %x:+[${port}] t:${box}* %d %cie* t:${box}* %co1 t:${box}* %d %i"
    done
  done
fi

# Macros and the clock gate cell are black boxes, as in synthesis, so the
# check covers the design's own logic only
yosys -q -l "$log" -p "
  read_verilog -sv syn/stubs/asap7_macros.v
  read_slang -D JV_ASAP7 -D SYNTHESIS --allow-toplevel-iface-ports $keep --top $top $args
  hierarchy -check -top $top
  $empty
  hierarchy -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
  $across
" >/dev/null

echo "elab $top ${params[*]//-G /}: no latch, loop, undriven or multiply driven net"
