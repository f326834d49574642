#!/usr/bin/env bash
# Elaborate with Yosys and fail on latches, combinational loops, undriven or multiply driven nets.
# With a fourth argument, the RAM wrappers map to ASAP7 macros, whose models in that file are
# kept as black boxes.
set -euo pipefail
top=$1
params=$2
log=$3
models=${4:-}
gopts=""
for p in $params; do
  gopts="$gopts ${p}"
done
macros=""
macro_check=""
if [ -n "$models" ]; then
  names=$(sed -n 's/^`INU_SIM_\(RAM\|REGFILE\)(\([a-z0-9_]*\),.*/\2/p' "$models")
  if [ -z "$names" ]; then
    echo "elab $top: no macro model in $models"
    exit 1
  fi
  macros="-DINU_ASAP7_MACROS $models"
  macro_check="select -assert-min 1 $(printf 't:%s ' $names)"
  for name in $names; do
    macros="$macros --blackboxed-module $name"
  done
fi
yosys -q -l "$log" -p "
  read_slang -DSYNTHESIS -f rtl/inu.f $macros --top $top $gopts
  hierarchy -check -top $top
  $macro_check
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
" >/dev/null
echo "elab $top${models:+ with macros}: no latch, loop, undriven or multiply driven net"
