#!/usr/bin/env bash
# Build the top-level testbench once and run the listed tests side by side
set -u
build=$1
sim_flags=$2
run_flags=$3
shift 3
dir=$build/top
parallel=${TEST_PARALLEL:-$(nproc)}
mkdir -p "$dir" "$build/results" "$build/coverage/data"

if [ $# -eq 0 ]; then
  echo "FAIL no tests listed" > "$build/results/top.list"
  echo "== top: FAIL (no tests listed in dv/tb/tests.list)"
  exit 1
fi

echo "== top: build"
# shellcheck disable=SC2086
if ! verilator $sim_flags -f dv/tb/files.f --top-module tb_top -Mdir "$dir" \
    > "$dir/build.log" 2>&1; then
  tail -n 30 "$dir/build.log"
  for entry in "$@"; do
    echo "FAIL build error" > "$build/results/top.${entry%%:*}.${entry##*:}"
  done
  echo "== top: FAIL (build)"
  exit 1
fi

# Run one test and record its verdict
run_test() {
  local test=${1%%:*} seed=${1##*:}
  local name=$test.$seed
  local log=$dir/$name.log
  local result=$build/results/top.$name
  echo "== top $name: run"
  # shellcheck disable=SC2086
  timeout 1800 "$dir/Vtb_top" $run_flags "+TEST=$test" "+SEED=$seed" "+corpus=$build/corpus" \
    "+verilator+coverage+file+$build/coverage/data/top_${test}_$seed.dat" > "$log" 2>&1
  local status=$?
  grep -h "^PERF" "$log"
  if [ $status -eq 0 ] && grep -q "TEST PASSED" "$log" \
      && ! grep -qE "TEST FAILED|%Error|%Fatal" "$log"; then
    echo "PASS" > "$result"
    echo "== top $name: PASS"
  elif [ $status -eq 124 ]; then
    echo "FAIL timeout, see $log" > "$result"
    echo "== top $name: FAIL (wall-clock time-out, log $log)"
  else
    tail -n 10 "$log"
    echo "FAIL exit $status, see $log" > "$result"
    echo "== top $name: FAIL (exit $status, log $log)"
  fi
}
export -f run_test
export dir build run_flags

printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_test "$@"' _ {}
! grep -q FAIL "$build"/results/top.* 2>/dev/null
