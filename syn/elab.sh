#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration check of one shipped build
# ============================================================================
set -euo pipefail

filelist=$1
top=$2
log=$3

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

args=$(expand "$filelist" | tr '\n' ' ')

# Macros and the clock gate cell are black boxes, as in synthesis, so the
# check covers the design's own logic only
yosys -q -l "$log" -p "
  read_verilog -sv syn/stubs/asap7_macros.v
  read_slang -D JV_ASAP7 -D SYNTHESIS --top $top $args
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
" >/dev/null

echo "elab $top: no latch, loop, undriven or multiply driven net"
