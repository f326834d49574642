#!/usr/bin/env bash
# Elaborate with Yosys and fail on latches, combinational loops, undriven or multiply driven nets.
set -euo pipefail
top=$1
params=$2
log=$3
gopts=""
for p in $params; do
  gopts="$gopts ${p}"
done
yosys -q -l "$log" -p "
  read_slang -DSYNTHESIS -f rtl/inu.f --top $top $gopts
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
" >/dev/null
echo "elab $top: no latch, loop, undriven or multiply driven net"
