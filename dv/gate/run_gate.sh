#!/usr/bin/env bash
# Gate-level checks of the synthesized netlist
set -u
dir=$1
netlist=$2
top=$3
sim_flags=$4
run_flags=$5
corpus=$6
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow_home/platforms/asap7/verilog/stdcell
build_limit=${GATE_BUILD_TIMEOUT:-14400}
run_limit=${GATE_RUN_TIMEOUT:-3600}
mkdir -p "$dir"
status=0

fail() {
  echo "== gate: FAIL ($1)"
  exit 1
}

# Check tools and inputs
for tool in yosys verilator iverilog vvp timeout; do
  command -v "$tool" > /dev/null || fail "$tool not on PATH"
done
[ -f "$netlist" ] || fail "no netlist at $netlist, run make synth first"
cell_models=$(ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v 2> /dev/null)
[ "$(echo "$cell_models" | grep -c .)" -eq 5 ] || fail "ASAP7 RVT cell models missing in $cells"
grep -qE "^module $top *\(" "$netlist" || fail "no module $top in $netlist"
echo "== gate: $top netlist $netlist"
echo "== gate: $(grep -cE '^  [A-Za-z][A-Za-z0-9_]* +[^ ]+ +\($' "$netlist") cells"

# Find where the unit sits in the engine
rtl_files=$(grep -vE '^[-+]' rtl/abz_top.f)
if [ "$top" = abz_top ]; then
  unit_file=""
  instances=u_dut
  reach="u_dut\."
else
  # shellcheck disable=SC2086
  unit_file=$(grep -lE "^module $top\b" $rtl_files)
  [ "$(echo "$unit_file" | grep -c .)" -eq 1 ] || fail "$top is not defined once in rtl/abz_top.f"
  # shellcheck disable=SC2086
  instances=$(sed -nE "s/^ *$top +(u_[A-Za-z0-9_]+) *\(.*/\1/p" $rtl_files | sort -u | tr '\n' ' ')
  [ -n "$instances" ] || fail "$top has no instance in the engine"
  reach="u_dut\.([A-Za-z0-9_]+\.)*($(echo $instances | tr ' ' '|'))\."
fi
echo "== gate: swapped instances $instances"

# Run the top-level smoke test with the netlist in place of the RTL
run_smoke() {
  local flat=$dir/${top}_flat.v start code
  if [ ! -d "$corpus" ]; then
    echo "== gate smoke: FAIL (no corpus at $corpus)"
    return 1
  fi

  # Flatten the cells for Verilator
  echo "== gate smoke: flatten with yosys"
  start=$SECONDS
  if ! GATE_NETLIST=$netlist GATE_TOP=$top GATE_FLAT=$flat FLOW_HOME=$flow_home TMPDIR=/tmp \
      timeout "$build_limit" yosys -q -l "$dir/flatten.log" -c dv/gate/flatten.tcl \
      > /dev/null 2>&1; then
    tail -n 20 "$dir/flatten.log"
    echo "== gate smoke: FAIL (yosys could not flatten the netlist)"
    return 1
  fi
  echo "== gate smoke: flattened in $((SECONDS - start)) s"

  # Drop the testbench forces that pass through a swapped instance. Only the decompressor's
  # CRC-32 force does so, and smoke never asserts crc_corrupt.
  grep -nE "(force|release) +$reach" dv/tb/tb_top.sv | sed 's/^/== gate smoke: drop tb_top.sv:/'
  grep -vE "(force|release) +$reach" dv/tb/tb_top.sv > "$dir/tb_top.sv"
  if grep -qE "$reach" "$dir/tb_top.sv"; then
    grep -nE "$reach" "$dir/tb_top.sv"
    echo "== gate smoke: FAIL (testbench still reaches into $instances)"
    return 1
  fi

  # List the sources, keeping the RTL of every other unit
  {
    echo "+incdir+rtl/include"
    if [ "$top" = abz_top ]; then
      grep '_pkg\.sv$' rtl/abz_top.f
    else
      grep -vxF "$unit_file" rtl/abz_top.f | grep -v '^+incdir+rtl/include$'
    fi
    echo "$flat"
    ls rtl/prim/asap7/*.sv
    grep -v -e '^-f rtl/abz_top.f' -e 'tb_top\.sv$' -e '^+incdir+rtl/include' dv/tb/files.f
    echo "$dir/tb_top.sv"
  } > "$dir/files.f"

  # Build without line coverage, which would count every gate. The C++ is compiled one file at a
  # time without optimization, because gcc at -Os takes far longer over a flat netlist than the run.
  echo "== gate smoke: build"
  start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$build_limit" verilator ${sim_flags//--coverage-line/} -Wno-lint -Wno-style \
    --output-groups 0 -CFLAGS -O0 -f "$dir/files.f" --top-module tb_top -Mdir "$dir/smoke" \
    > "$dir/smoke_build.log" 2>&1
  code=$?
  if [ $code -ne 0 ]; then
    tail -n 30 "$dir/smoke_build.log"
    [ $code -eq 124 ] && echo "== gate smoke: FAIL (build time-out after $build_limit s)" \
      || echo "== gate smoke: FAIL (build)"
    return 1
  fi
  echo "== gate smoke: built in $((SECONDS - start)) s"

  echo "== gate smoke: run"
  start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$run_limit" "$dir/smoke/Vtb_top" $run_flags +TEST=smoke +SEED=1 "+corpus=$corpus" \
    "+verilator+coverage+file+$dir/smoke_coverage.dat" > "$dir/smoke.log" 2>&1
  code=$?
  tail -n 5 "$dir/smoke.log"
  echo "== gate smoke: ran in $((SECONDS - start)) s"
  if [ $code -eq 0 ] && grep -q "TEST PASSED" "$dir/smoke.log" \
      && ! grep -qE "TEST FAILED|%Error|%Fatal" "$dir/smoke.log"; then
    echo "== gate smoke: PASS"
    return 0
  fi
  [ $code -eq 124 ] && echo "== gate smoke: FAIL (run time-out after $run_limit s)"
  echo "== gate smoke: FAIL (exit $code, log $dir/smoke.log)"
  return 1
}

run_smoke || status=1

# Leave reset from X in Icarus with the PDK cell models
echo "== gate reset_x: build"
# shellcheck disable=SC2086
if ! python3 dv/gate/make_reset_tb.py "$netlist" "$top" "$dir/tb_reset_x.v"; then
  echo "== gate reset_x: FAIL (no testbench)"
  status=1
elif ! timeout "$build_limit" iverilog -g2012 -o "$dir/reset_x.vvp" -s tb_reset_x \
    "$dir/tb_reset_x.v" "$netlist" $cell_models "$cells/empty.v" rtl/prim/asap7/*.sv \
    > "$dir/reset_x_build.log" 2>&1; then
  grep -v "sorry: ifnone" "$dir/reset_x_build.log" | tail -n 30
  echo "== gate reset_x: FAIL (build)"
  status=1
else
  echo "== gate reset_x: run"
  start=$SECONDS
  timeout "$run_limit" vvp -n "$dir/reset_x.vvp" > "$dir/reset_x.log" 2>&1
  code=$?
  grep "^reset_x\|TEST" "$dir/reset_x.log"
  echo "== gate reset_x: ran in $((SECONDS - start)) s"
  if [ $code -eq 0 ] && grep -q "TEST PASSED" "$dir/reset_x.log" \
      && ! grep -q "TEST FAILED" "$dir/reset_x.log"; then
    echo "== gate reset_x: PASS"
  else
    echo "== gate reset_x: FAIL (exit $code, log $dir/reset_x.log)"
    status=1
  fi
fi

echo "== gate: $top $([ $status -eq 0 ] && echo PASS || echo FAIL)"
exit $status
