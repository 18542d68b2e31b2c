#!/usr/bin/env bash
# Build the top-level testbench once and run the listed tests side by side
set -u
build=$1
sim_flags=$2
run_flags=$3
shift 3
name=${TOP_NAME:-top}
dir=$build/$name
parallel=${TEST_PARALLEL:-$(nproc)}
mkdir -p "$dir" "$build/results" "$build/coverage/data"

if [ $# -eq 0 ]; then
  echo "FAIL no tests listed" > "$build/results/$name.list"
  echo "== $name: FAIL (no tests listed)"
  exit 1
fi

# Record a build failure against every listed test
build_failed() {
  for entry in "$@"; do
    echo "FAIL $reason" > "$build/results/$name.${entry%%:*}.${entry##*:}"
  done
  echo "== $name: FAIL ($reason)"
  exit 1
}

# Check the source files named in the flags, since a pattern that matches nothing stays as it is
for word in $sim_flags; do
  if [[ $word == *.sv && ! -f $word ]]; then
    reason="source $word is missing"
    build_failed "$@"
  fi
done

echo "== $name: build"
begin=$SECONDS
# shellcheck disable=SC2086
if ! verilator $sim_flags -f dv/tb/files.f --top-module tb_top -Mdir "$dir" \
    > "$dir/build.log" 2>&1; then
  tail -n 30 "$dir/build.log"
  reason="build error, see $dir/build.log"
  build_failed "$@"
fi
echo "== $name: built in $((SECONDS - begin)) s"

# Run one test and record its verdict
run_test() {
  local test=${1%%:*} seed=${1##*:}
  local run=$test.$seed
  local log=$dir/$run.log
  local result=$build/results/$name.$run
  local begin=$SECONDS
  echo "== $name $run: run"
  # shellcheck disable=SC2086
  timeout 1800 "$dir/Vtb_top" $run_flags "+TEST=$test" "+SEED=$seed" "+corpus=$build/corpus" \
    "+verilator+coverage+file+$build/coverage/data/${name}_${test}_$seed.dat" > "$log" 2>&1
  local status=$?
  grep -h "^PERF" "$log"
  if [ $status -eq 0 ] && grep -q "TEST PASSED" "$log" \
      && ! grep -qE "TEST FAILED|%Error|%Fatal" "$log"; then
    echo "PASS" > "$result"
    echo "== $name $run: PASS ($((SECONDS - begin)) s)"
  elif [ $status -eq 124 ]; then
    echo "FAIL timeout, see $log" > "$result"
    echo "== $name $run: FAIL (wall-clock time-out, log $log)"
  else
    tail -n 10 "$log"
    echo "FAIL exit $status, see $log" > "$result"
    echo "== $name $run: FAIL (exit $status after $((SECONDS - begin)) s, log $log)"
  fi
}
export -f run_test
export dir build run_flags name

printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_test "$@"' _ {}
for entry in "$@"; do
  grep -q '^PASS' "$build/results/$name.${entry%%:*}.${entry##*:}" 2> /dev/null || exit 1
done
