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
mkdir -p "$dir"
status=0

fail() {
  echo "== gate: FAIL ($1)"
  exit 1
}

# Check tools and inputs
for tool in yosys verilator iverilog vvp; do
  command -v "$tool" > /dev/null || fail "$tool not on PATH"
done
[ -f "$netlist" ] || fail "no netlist at $netlist, run make synth first"
cell_models=$(ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v 2> /dev/null)
[ "$(echo "$cell_models" | grep -c .)" -eq 5 ] || fail "ASAP7 RVT cell models missing in $cells"
echo "== gate: $top netlist $netlist"

# Run the top-level smoke test on the netlist
run_smoke() {
  if [ ! -d "$corpus" ]; then
    echo "== gate smoke: FAIL (no corpus at $corpus)"
    return 1
  fi

  # Flatten the cells for Verilator
  echo "== gate smoke: flatten with yosys"
  if ! GATE_NETLIST=$netlist GATE_TOP=$top GATE_FLAT=$dir/abz_top_flat.v FLOW_HOME=$flow_home \
      TMPDIR=/tmp yosys -q -l "$dir/flatten.log" -c dv/gate/flatten.tcl > /dev/null 2>&1; then
    tail -n 20 "$dir/flatten.log"
    echo "== gate smoke: FAIL (yosys could not flatten the netlist)"
    return 1
  fi
  grep -E "^ +[0-9]+ cells$" "$dir/flatten.log" | tail -n 1

  # Swap the RTL for the netlist in the top-level testbench. The CRC force is dropped, because
  # the flat netlist has no u_inflate.crc32 and the smoke test never asserts crc_corrupt.
  sed -e '/u_dut\.u_inflate\.crc32/d' dv/tb/tb_top.sv > "$dir/tb_top.sv"
  if grep -q "u_dut\." "$dir/tb_top.sv"; then
    echo "== gate smoke: FAIL (testbench still reaches into the RTL hierarchy)"
    return 1
  fi
  {
    echo "+incdir+rtl/include"
    grep '_pkg\.sv$' rtl/abz_top.f
    echo "$dir/abz_top_flat.v"
    ls rtl/prim/asap7/*.sv
    grep -v -e '^-f rtl/abz_top.f' -e 'tb_top\.sv$' -e '^+incdir+rtl/include' dv/tb/files.f
    echo "$dir/tb_top.sv"
  } > "$dir/files.f"

  echo "== gate smoke: build"
  # shellcheck disable=SC2086
  if ! verilator $sim_flags -Wno-lint -Wno-style -f "$dir/files.f" --top-module tb_top \
      -Mdir "$dir/smoke" > "$dir/smoke_build.log" 2>&1; then
    tail -n 30 "$dir/smoke_build.log"
    echo "== gate smoke: FAIL (build)"
    return 1
  fi

  echo "== gate smoke: run"
  # shellcheck disable=SC2086
  timeout 3600 "$dir/smoke/Vtb_top" $run_flags +TEST=smoke +SEED=1 "+corpus=$corpus" \
    > "$dir/smoke.log" 2>&1
  code=$?
  tail -n 5 "$dir/smoke.log"
  if [ $code -eq 0 ] && grep -q "TEST PASSED" "$dir/smoke.log" \
      && ! grep -qE "TEST FAILED|%Error|%Fatal" "$dir/smoke.log"; then
    echo "== gate smoke: PASS"
    return 0
  fi
  echo "== gate smoke: FAIL (exit $code, log $dir/smoke.log)"
  return 1
}

if [ "$top" = abz_top ]; then
  run_smoke || status=1
else
  echo "== gate smoke: FAIL (not run, the top-level test needs the abz_top netlist)"
  status=1
fi

# Leave reset from X in Icarus with the PDK cell models
echo "== gate reset_x: build"
# shellcheck disable=SC2086
if ! python3 dv/gate/make_reset_tb.py "$netlist" "$top" "$dir/tb_reset_x.v"; then
  echo "== gate reset_x: FAIL (no testbench)"
  status=1
elif ! iverilog -g2012 -o "$dir/reset_x.vvp" -s tb_reset_x "$dir/tb_reset_x.v" "$netlist" \
    $cell_models "$cells/empty.v" rtl/prim/asap7/*.sv > "$dir/reset_x_build.log" 2>&1; then
  grep -v "sorry: ifnone" "$dir/reset_x_build.log" | tail -n 30
  echo "== gate reset_x: FAIL (build)"
  status=1
else
  echo "== gate reset_x: run"
  timeout 3600 vvp -n "$dir/reset_x.vvp" > "$dir/reset_x.log" 2>&1
  code=$?
  grep "^reset_x\|TEST" "$dir/reset_x.log"
  if [ $code -eq 0 ] && grep -q "TEST PASSED" "$dir/reset_x.log" \
      && ! grep -q "TEST FAILED" "$dir/reset_x.log"; then
    echo "== gate reset_x: PASS"
  else
    echo "== gate reset_x: FAIL (exit $code, log $dir/reset_x.log)"
    status=1
  fi
fi

exit $status
