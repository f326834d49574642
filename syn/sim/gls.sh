#!/usr/bin/env bash
set -u

netlist=$1
cells=$2
work=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
macros=$root/syn/sim/fakeram_models.sv
smoke_case=${GLS_CASE:-$root/dv/tests/cases/gls_smoke.json}
timeout_s=${GLS_TIMEOUT:-3600}
smoke_timeout_s=${GLS_SMOKE_TIMEOUT:-10800}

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
[ -f "$smoke_case" ] || missing+=("smoke case $smoke_case")
cell_files=()
for f in "$cells"/*RVT*.v "$cells"/empty.v; do
  [ -f "$f" ] && cell_files+=("$f")
done
[ -f "$cells/empty.v" ] && [ ${#cell_files[@]} -gt 1 ] || missing+=("ASAP7 cell models in $cells")
for tool in iverilog vvp python3; do
  command -v $tool >/dev/null || missing+=("tool $tool")
done
if [ ${#missing[@]} -gt 0 ]; then
  for m in "${missing[@]}"; do
    echo "gls: missing $m"
  done
  verdict x-reset FAIL "not run, missing ${missing[0]}"
  verdict smoke FAIL "not run, missing ${missing[0]}"
  finish
fi
mkdir -p "$work"
echo "netlist $netlist, $(grep -c '_ASAP7_75t_R\|fakeram\|fakeregfile' "$netlist") cell and macro instances"

# Compiles one testbench top with the netlist and the models in Icarus, with the cell models
# of sim_cells and the defines of sim_defs. Icarus ignores the specify blocks of the cell
# models (zero delay) and says so once per cell.
compile_s=0
compile() {
  local top=$1 dir=$2 code start
  mkdir -p "$dir"
  start=$SECONDS
  timeout "$timeout_s" iverilog -g2012 "${sim_defs[@]}" -o "$dir/tb.vvp" -s "$top" \
    "$root/syn/sim/$top.sv" "$netlist" "$macros" "${sim_cells[@]}" >"$dir/compile.log" 2>&1
  code=$?
  compile_s=$((SECONDS - start))
  if [ $code -eq 124 ]; then
    compile_error="compile timed out after $timeout_s s"
  elif [ $code -ne 0 ]; then
    compile_error="compile failed: $(grep -v 'sorry: ifnone' "$dir/compile.log" | grep -m1 -i error)"
  fi
  return $code
}

# RESET FROM UNKNOWN STATE
# The cell models are read as they come, so every flip-flop and macro word starts unknown.
xdir=$work/xreset
sim_cells=("${cell_files[@]}")
sim_defs=()
if ! compile tb_gls_xreset "$xdir"; then
  verdict x-reset FAIL "$compile_error (log $xdir/compile.log)"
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

# SMOKE CASE
# The reference model writes the stimulus and the expected output. Every flip-flop starts at
# zero and every macro word and idle macro output holds random data, as state does in
# silicon and in the RTL runs. An unknown start would leak through the synthesized gates
# where the RTL selects a register or a macro output away with a multiplexer. The flip-flops
# get their start value from a copy of the cell models with an initial statement in each
# sequential primitive, made in the build folder.
sdir=$work/smoke
rm -rf "$sdir"/stim.txt "$sdir"/expect.txt "$sdir"/out.txt "$sdir"/sim.log "$sdir"/cells
mkdir -p "$sdir/cells"
sim_cells=()
for f in "${cell_files[@]}"; do
  sed 's/^\(\s*\)table$/\1initial q = 1'"'"'b0;\n\1table/' "$f" >"$sdir/cells/$(basename "$f")"
  sim_cells+=("$sdir/cells/$(basename "$f")")
done
sim_defs=(-DINU_SIM_RANDOM)
primitives=$(cat "${cell_files[@]}" | grep -c '^\s*table$')
started=$(cat "${sim_cells[@]}" | grep -c "^\s*initial q = 1'b0;$")
name=$(basename "$smoke_case" .json)
if [ "$primitives" -eq 0 ] || [ "$started" -ne "$primitives" ]; then
  verdict smoke FAIL "$name: start values set in $started of $primitives sequential primitives of the cell models"
elif ! python3 "$root/dv/model/gen_case.py" "$smoke_case" "$sdir" >"$sdir/gen.log" 2>&1; then
  verdict smoke FAIL "$name: case generation failed (log $sdir/gen.log)"
elif [ "$(python3 -c 'import json, sys; b = json.load(open(sys.argv[1]))["build"]; print(b["MAX_WIDTH"], b["IN_BITS"], b["MAX_STAGGER"])' "$sdir/case.json")" != "3840 12 64" ]; then
  verdict smoke FAIL "$name: not a case of the default build, which is the only one synthesized"
elif ! compile tb_gls_smoke "$sdir"; then
  verdict smoke FAIL "$name: $compile_error (log $sdir/compile.log)"
else
  seed=$(python3 -c 'import json, sys; c = json.load(open(sys.argv[1])); print(int(c.get("tb_seed", c.get("seed", 1))))' "$smoke_case")
  start=$SECONDS
  timeout "$smoke_timeout_s" vvp -n "$sdir/tb.vvp" +case_dir="$sdir" +seed="$seed" >"$sdir/sim.log" 2>&1
  code=$?
  run_s=$((SECONDS - start))
  grep '^tb_gls_smoke: [0-9]* cycles' "$sdir/sim.log"
  figures=$(sed -n 's/^tb_gls_smoke: \([0-9]*\) cycles.*, \([0-9]*\) compared with the expectation$/\1 cycles, \2 beats compared/p' "$sdir/sim.log")
  if [ $code -eq 124 ]; then
    progress=$(grep '^tb_gls_smoke: cycle ' "$sdir/sim.log" | tail -n 1 | sed 's/^tb_gls_smoke: //')
    verdict smoke FAIL "$name: simulation timed out after $smoke_timeout_s s${progress:+ at $progress} (log $sdir/sim.log)"
  elif [ $code -eq 0 ] && tail -n 3 "$sdir/sim.log" | grep -q '^TEST PASSED'; then
    verdict smoke PASS "$name: $figures (compile ${compile_s} s, run ${run_s} s)"
  else
    reason=$(grep -m1 '^TEST FAILED' "$sdir/sim.log" | sed 's/^TEST FAILED: //')
    verdict smoke FAIL "$name: ${reason:-no verdict, exit $code} (log $sdir/sim.log)"
  fi
fi

finish
