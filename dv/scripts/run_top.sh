#!/usr/bin/env bash
# Build the top-level testbench once and run each listed test
set -u
build=$1
sim_flags=$2
run_flags=$3
shift 3
dir=$build/top
mkdir -p "$dir" "$build/results"

if [ $# -eq 0 ]; then
  echo "FAIL no top-level tests listed" > "$build/results/top.list"
  echo "== top: FAIL (no tests listed in dv/tb/tests.list)"
  exit 1
fi

echo "== top: build"
# shellcheck disable=SC2086
if ! verilator $sim_flags -f dv/tb/files.f --top-module tb_top -Mdir "$dir" \
    > "$dir/build.log" 2>&1; then
  tail -n 30 "$dir/build.log"
  for entry in "$@"; do
    echo "FAIL build error" > "$build/results/top.${entry%%:*}"
  done
  echo "== top: FAIL (build)"
  exit 1
fi

failed=0
for entry in "$@"; do
  test=${entry%%:*}
  seed=${entry##*:}
  log=$dir/$test.log
  echo "== top $test (seed $seed): run"
  # shellcheck disable=SC2086
  timeout 900 "$dir/Vtb_top" $run_flags "+TEST=$test" "+SEED=$seed" "+corpus=$build/corpus" \
    > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "TEST PASSED" "$log" \
      && ! grep -qE "TEST FAILED|%Error|%Fatal" "$log"; then
    echo "PASS" > "$build/results/top.$test"
    echo "== top $test: PASS"
  elif [ $status -eq 124 ]; then
    echo "FAIL timeout, see $log" > "$build/results/top.$test"
    echo "== top $test: FAIL (wall-clock time-out, log $log)"
    failed=1
  else
    tail -n 10 "$log"
    echo "FAIL exit $status, see $log" > "$build/results/top.$test"
    echo "== top $test: FAIL (exit $status, log $log)"
    failed=1
  fi
done
exit $failed
