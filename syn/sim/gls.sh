#!/usr/bin/env bash
set -u

netlist=$1
cells=$2
work=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
macros=$root/syn/sim/fakeram_models.sv
timeout_s=${GLS_TIMEOUT:-3600}

passed=0
failed=0
summary=()

verdict() {
  if [ "$2" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  summary+=("$2 $1: $3")
  echo "$2 $1: $3"
}

finish() {
  echo
  echo "gate-level summary ($netlist)"
  printf '  %s\n' "${summary[@]}"
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
}

# INPUTS
missing=()
[ -f "$netlist" ] || missing+=("netlist $netlist (run make synth first)")
[ -f "$macros" ] || missing+=("macro models $macros")
cell_files=()
for f in "$cells"/*RVT*.v "$cells"/empty.v; do
  [ -f "$f" ] && cell_files+=("$f")
done
[ -f "$cells/empty.v" ] && [ ${#cell_files[@]} -gt 1 ] || missing+=("ASAP7 cell models in $cells")
for tool in iverilog vvp; do
  command -v $tool >/dev/null || missing+=("tool $tool")
done
if [ ${#missing[@]} -gt 0 ]; then
  for m in "${missing[@]}"; do
    echo "gls: missing $m"
  done
  verdict x-reset FAIL "not run, missing ${missing[0]}"
  finish
fi
mkdir -p "$work"
echo "netlist $netlist, $(grep -c '_ASAP7_75t_R\|fakeram\|fakeregfile' "$netlist") cell and macro instances"

# RESET FROM UNKNOWN STATE, ICARUS
# The cell models are read as they come. Icarus ignores their specify blocks (zero delay) and
# says so once per cell.
xdir=$work/xreset
mkdir -p "$xdir"
start=$SECONDS
timeout "$timeout_s" iverilog -g2012 -o "$xdir/tb.vvp" -s tb_gls_xreset "$root/syn/sim/tb_gls_xreset.sv" \
  "$netlist" "$macros" "${cell_files[@]}" >"$xdir/compile.log" 2>&1
code=$?
compile_s=$((SECONDS - start))
if [ $code -ne 0 ]; then
  reason=$([ $code -eq 124 ] && echo "compile timed out after $timeout_s s" ||
    echo "compile failed: $(grep -v 'sorry: ifnone' "$xdir/compile.log" | grep -m1 -i error)")
  verdict x-reset FAIL "$reason (log $xdir/compile.log)"
else
  start=$SECONDS
  timeout "$timeout_s" vvp -n "$xdir/tb.vvp" >"$xdir/sim.log" 2>&1
  code=$?
  run_s=$((SECONDS - start))
  sed -n '/^  [a-z_]*_[io]\(\[[0-9]\]\)\? /p' "$xdir/sim.log"
  if [ $code -eq 124 ]; then
    verdict x-reset FAIL "simulation timed out after $timeout_s s (log $xdir/sim.log)"
  elif [ $code -eq 0 ] && tail -n 3 "$xdir/sim.log" | grep -q '^TEST PASSED'; then
    verdict x-reset PASS "every control output known after reset (compile ${compile_s} s, run ${run_s} s)"
  else
    unknown=$(grep ' unknown in ' "$xdir/sim.log" | awk '{print $1}' | xargs)
    reason=${unknown:+unknown: $unknown}
    reason=${reason:-$(grep -m1 'ERROR' "$xdir/sim.log" || echo "no verdict, exit $code")}
    verdict x-reset FAIL "$reason (log $xdir/sim.log)"
  fi
fi

finish
