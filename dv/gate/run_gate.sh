#!/usr/bin/env bash
# Gate-level checks of a synthesized netlist
set -u
dir=$1
netlist=$2
top=$3
sim_flags=$4
run_flags=$5
corpus=$6
shift 6
checks=("$@")
tests=()
for entry in "${checks[@]}"; do
  [ "$entry" != reset_x ] && tests+=("$entry")
done
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow_home/platforms/asap7/verilog/stdcell
build_limit=${GATE_BUILD_TIMEOUT:-14400}
run_limit=${GATE_RUN_TIMEOUT:-3600}
floor_mb=${GATE_MEM_FLOOR_MB:-2048}
hier=${GATE_HIER:-1}
hier_jobs=${GATE_HIER_JOBS:-2}
block_max=${GATE_BLOCK_MAX:-300000}
block_min=${GATE_BLOCK_MIN:-2000}
module=$top${GATE_PATH:+\$$GATE_PATH}
mkdir -p "$dir"
rm -f "$dir"/*.result

fail() {
  echo "== gate: FAIL ($1)"
  exit 1
}

# Record one verdict for the summary
verdict() {
  echo "$2" > "$dir/$1.result"
  echo "== gate $1: $2"
}

# Run one step with the time and memory limits
limited() {
  local label=$1 limit=$2 log=$3
  shift 3
  python3 dv/gate/run_limited.py --label "$label" --timeout "$limit" --floor-mb "$floor_mb" \
    --log "$log" -- "$@" | tee -a "$dir/usage.txt"
  return "${PIPESTATUS[0]}"
}

# Check tools and inputs
for tool in yosys verilator iverilog vvp python3; do
  command -v "$tool" > /dev/null || fail "$tool not on PATH"
done
[ ${#checks[@]} -gt 0 ] || fail "no checks named in GATE_TESTS"
for entry in "${tests[@]}"; do
  [[ $entry =~ ^[a-z0-9_]+:[0-9]+$ ]] || fail "$entry is neither reset_x nor test:seed"
done
[[ $hier =~ ^[01]$ ]] || fail "GATE_HIER is 1 for a hierarchical build or 0 for a flat one, not $hier"
[ -f "$netlist" ] || fail "no netlist at $netlist, run make synth first"
cell_models=$(ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v 2> /dev/null)
[ "$(echo "$cell_models" | grep -c .)" -eq 5 ] || fail "ASAP7 RVT cell models missing in $cells"
grep -qF -e "module $module(" -e "module $module (" -e "module \\$module (" "$netlist" \
  || fail "no module $module in $netlist"
[ "$module" = "$top" ] || [ "$hier" -eq 1 ] || fail "GATE_PATH needs the hierarchical build"
: > "$dir/usage.txt"
echo "== gate: $top netlist $netlist$([ "$module" != "$top" ] && echo ", module $module")"
echo "== gate: $(grep -c '^module ' "$netlist") modules," \
  "$(grep -cE '^ +[A-Za-z0-9_]+_ASAP7_75t_[RLS] ' "$netlist") standard cells," \
  "$(grep -cE '^ +fake[a-z0-9_]+ ' "$netlist") RAM macros"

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

# Build one hierarchy block into a library, or keep the library of an earlier run of the same
# block. Verilator builds only a block below its top, so the run has a holder module as its top.
# The C++ is compiled by a second make, because with a job count the make that Verilator starts
# verilates the block twice at once.
build_block() {
  local block=$1 signature=$2 work=$dir/hier/$1
  if [ "$(cat "$work/built" 2> /dev/null)" = "$signature" ]; then
    echo "== gate block $block: kept from an earlier build of the same netlist"
    return
  fi
  rm -rf "$work"
  mkdir -p "$work"
  echo "module gate_hold; $block u_block (); endmodule" > "$work/gate_hold.v"
  # shellcheck disable=SC2016
  if limited "block $block" "$build_limit" "$work.log" bash -c \
      'verilator "${@:2}" && make -C "$1" -f Vgate_hold_hier.mk -j 2 hier_build' _ "$work" \
      --cc --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
      --output-groups 0 -CFLAGS -O0 -fno-dfg --hierarchical "$dir/blocks.vlt" \
      rtl/prim/asap7/*.sv "$work/gate_hold.v" -y "$dir/blocks" --top-module gate_hold \
      -Mdir "$work"; then
    echo "$signature" > "$work/built"
  else
    grep -E "%Error|Error [0-9]" "$work.log" | head -n 10
  fi
}

# Build the top-level testbench with the netlist in place of the RTL
build_tb() {
  local flat="" code missing
  if [ ! -d "$corpus" ]; then
    echo "== gate build: no corpus at $corpus"
    return 1
  fi

  # Write the cell functions. A flat build flattens a unit, so that its modules cannot clash
  # with the RTL, and a hierarchical build renames them instead.
  [ "$top" != abz_top ] && [ "$hier" -eq 0 ] && flat=$dir/${top}_flat.v
  echo "== gate build: cell functions$([ -n "$flat" ] && echo " and flat $top") in yosys"
  if ! limited yosys "$build_limit" "$dir/yosys.log" env GATE_NETLIST="$netlist" GATE_TOP="$top" \
      GATE_CELLS="$dir/cells.v" GATE_FLAT="$flat" FLOW_HOME="$flow_home" TMPDIR=/tmp \
      yosys -c dv/gate/netlist.tcl; then
    tail -n 20 "$dir/yosys.log"
    echo "== gate build: yosys could not read the netlist"
    return 1
  fi

  # Refuse cells whose function yosys could not read, because their outputs would float
  missing=$(comm -12 \
    <(sed -nE 's/^Ignoring cell ([A-Za-z0-9_]+) with missing function.*/\1/p' "$dir/yosys.log" | sort -u) \
    <(grep -oE '^ +[A-Za-z0-9_]+_ASAP7_75t_[RLS] ' "$netlist" | tr -d ' ' | sort -u))
  if [ -n "$missing" ]; then
    echo "== gate build: no function for the cells $(echo $missing)"
    return 1
  fi

  # Drop the testbench forces that pass through a swapped instance
  grep -nE "(force|release) +$reach" dv/tb/tb_top.sv | sed 's/^/== gate build: drop tb_top.sv:/'
  grep -vE "(force|release) +$reach" dv/tb/tb_top.sv > "$dir/tb_top.sv"
  if grep -qE "$reach" "$dir/tb_top.sv"; then
    grep -nE "$reach" "$dir/tb_top.sv"
    echo "== gate build: testbench still reaches into $instances"
    return 1
  fi

  # Write each cell as its own logic, because Verilator needs far more memory for a cell instance
  echo "== gate build: cells to logic"
  if ! limited inline "$build_limit" "$dir/inline.log" \
      python3 dv/gate/inline_cells.py "$dir/cells.v" "${flat:-$netlist}" "$dir/${top}_gates.v"; then
    tail -n 5 "$dir/inline.log"
    return 1
  fi
  cat "$dir/inline.log"

  # Build each hierarchy block apart, with a Verilator run that reads only the block's own
  # modules. The testbench is kept out of these runs, because Verilator refuses to build a block
  # library where a delay is left.
  hier_libs=""
  if [ "$hier" -eq 1 ]; then
    echo "== gate build: hierarchy blocks of $block_min to $block_max cells"
    rm -rf "$dir/blocks" "$dir/blocks.vlt" "$dir/blocks.list"
    mkdir -p "$dir/blocks" "$dir/hier"
    if ! limited split "$build_limit" "$dir/split.log" python3 dv/gate/split_blocks.py \
        "$netlist" "$dir/${top}_gates.v" "$top" "$dir/blocks" --module "$module" \
        --max-cells "$block_max" --min-cells "$block_min"; then
      tail -n 5 "$dir/split.log"
      return 1
    fi
    cat "$dir/split.log"
    echo "== gate build: verilator on $(grep -c . "$dir/blocks.list") blocks, $hier_jobs at a time"
    prims=$(cat rtl/prim/asap7/*.sv dv/gate/run_gate.sh | sha1sum | cut -c1-40)
    while read -r block signature; do
      while [ "$(jobs -rp | wc -l)" -ge "$hier_jobs" ]; do
        wait -n
      done
      build_block "$block" "$signature$prims" < /dev/null &
    done < "$dir/blocks.list"
    wait
    for block in $(cut -d' ' -f1 "$dir/blocks.list"); do
      if [ ! -f "$dir/hier/$block/built" ]; then
        echo "== gate build: verilator failed on $block, log $dir/hier/$block.log"
        return 1
      fi
      hier_libs="$hier_libs $(sed -n '/^VM_HIER_LIBS :=/,/^$/p' "$dir/hier/$block/Vgate_hold_hier.mk" \
        | grep -oE '[^ ]+\.a' | sed "s#^#$(realpath "$dir/hier/$block")/#")"
    done
  fi

  # List the sources, keeping the RTL of every other unit
  {
    echo "+incdir+rtl/include"
    if [ "$top" = abz_top ]; then
      grep '_pkg\.sv$' rtl/abz_top.f
    else
      grep -vxF "$unit_file" rtl/abz_top.f | grep -v '^+incdir+rtl/include$'
    fi
    if [ "$hier" -eq 1 ]; then
      echo "$dir/blocks/$top.v"
      for library in $hier_libs; do
        wrapper=$(basename "$library" .a)
        echo "$(dirname "$library")/${wrapper#lib}.sv"
      done
      echo "-y $dir/blocks"
    else
      echo "$dir/${top}_gates.v"
    fi
    ls rtl/prim/asap7/*.sv
    grep -v -e '^-f rtl/abz_top.f' -e 'tb_top\.sv$' -e '^+incdir+rtl/include' dv/tb/files.f
    echo "$dir/tb_top.sv"
    echo "$hier_libs"
  } > "$dir/files.f"

  # Build without line coverage, which would count every gate. The C++ is compiled one file at a
  # time without optimization, because gcc at -Os takes far longer over a netlist than the run.
  # The DFG pass is left out because it costs a fifth of the Verilator time on a netlist.
  echo "== gate build: verilator"
  # shellcheck disable=SC2086
  limited verilator "$build_limit" "$dir/build.log" \
    verilator ${sim_flags//--coverage-line/} -Wno-lint -Wno-style --output-groups 0 -CFLAGS -O0 \
    -fno-dfg -f "$dir/files.f" --top-module tb_top -Mdir "$dir/obj"
  code=$?
  if [ $code -ne 0 ]; then
    grep -E "%Error" "$dir/build.log" | head -n 20
    echo "== gate build: verilator failed with exit $code"
    return 1
  fi

  # Say whether the record checker found an abz_cmd to bind to
  if grep -qs u_cmd_sva "$dir"/obj/*.h; then
    echo "== gate build: abz_cmd_sva is bound"
  else
    echo "== gate build: abz_cmd_sva is not bound, because no module abz_cmd is left"
  fi
}

# Run one top-level test on the built model
run_test() {
  local name=${1%%:*} seed=${1##*:} log control code
  log=$dir/$name.$seed.log

  # Refuse a test that drives a dropped force
  for control in $(grep -E "(force|release) +$reach" dv/tb/tb_top.sv | grep -oE 'ctl\.[a-z_]+' | sort -u); do
    if awk -v control="env.$control = 1" -F'"' '/super\.new\("/ { test = $2 }
        index($0, control) { print test }' dv/tb/*.svh | grep -qx "$name"; then
      verdict "$name.$seed" "FAIL ($name drives $control, whose force was dropped)"
      return
    fi
  done

  limited "$name.$seed" "$run_limit" "$log" "$dir/obj/Vtb_top" $run_flags "+TEST=$name" \
    "+SEED=$seed" "+corpus=$corpus" "+verilator+coverage+file+$dir/$name.$seed.dat"
  code=$?
  tail -n 3 "$log" | sed "s/^/== gate $name.$seed: /"
  if [ $code -eq 0 ] && grep -q "TEST PASSED" "$log" \
      && ! grep -qE "TEST FAILED|%Error|%Fatal" "$log"; then
    verdict "$name.$seed" PASS
  else
    verdict "$name.$seed" "FAIL (exit $code, log $log)"
  fi
}

if [ ${#tests[@]} -eq 0 ]; then
  echo "== gate: no top-level test named, so no Verilator build"
elif build_tb; then
  for entry in "${tests[@]}"; do
    echo "== gate ${entry/:/.}: run"
    run_test "$entry" &
  done
  wait
else
  for entry in "${tests[@]}"; do
    verdict "${entry/:/.}" "FAIL (no model built)"
  done
fi

# Release reset from X in Icarus with the PDK cell models
reset_x() {
  local code reason
  echo "== gate reset_x: testbench"
  if [ "$module" != "$top" ]; then
    verdict reset_x "FAIL (cannot run on the module $module of a larger netlist)"
    return
  fi
  if ! python3 dv/gate/make_reset_tb.py "$netlist" "$top" "$dir/tb_reset_x.v" \
      > "$dir/reset_x_tb.log" 2>&1; then
    reason=$(tail -n 1 "$dir/reset_x_tb.log")
    verdict reset_x "FAIL (cannot run, ${reason#make_reset_tb: })"
    return
  fi
  cat "$dir/reset_x_tb.log"
  echo "== gate reset_x: build"
  # shellcheck disable=SC2086
  if ! limited iverilog "$build_limit" "$dir/reset_x_build.log" \
      iverilog -g2012 -o "$dir/reset_x.vvp" -s tb_reset_x "$dir/tb_reset_x.v" "$netlist" \
      $cell_models "$cells/empty.v" rtl/prim/asap7/*.sv; then
    grep -v "sorry: ifnone" "$dir/reset_x_build.log" | tail -n 30
    verdict reset_x "FAIL (build)"
    return
  fi
  echo "== gate reset_x: run"
  limited vvp "$run_limit" "$dir/reset_x.log" vvp -n "$dir/reset_x.vvp"
  code=$?
  grep "^reset_x\|TEST" "$dir/reset_x.log"
  if [ $code -eq 0 ] && grep -q "TEST PASSED" "$dir/reset_x.log" \
      && ! grep -q "TEST FAILED" "$dir/reset_x.log"; then
    verdict reset_x PASS
  else
    verdict reset_x "FAIL (exit $code, log $dir/reset_x.log)"
  fi
}

for entry in "${checks[@]}"; do
  [ "$entry" = reset_x ] && reset_x
done

# Summarize every check with its time and memory
echo "== gate: $top summary"
cat "$dir/usage.txt"
status=0
for entry in "${checks[@]}"; do
  result=$(cat "$dir/${entry/:/.}.result" 2> /dev/null || echo "FAIL (no verdict)")
  echo "== gate: ${entry/:/.} $result"
  [ "$result" = PASS ] || status=1
done
echo "== gate: $top $([ $status -eq 0 ] && echo PASS || echo FAIL)"
exit $status
