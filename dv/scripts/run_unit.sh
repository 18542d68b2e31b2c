#!/usr/bin/env bash
# Build and run one unit testbench
set -u
name=$1
build=$2
sim_flags=$3
run_flags=$4
dir=$build/unit/$name
result=$build/results/unit.$name
mkdir -p "$dir" "$build/results" "$build/coverage/data"

echo "== unit $name: build"
begin=$SECONDS
# shellcheck disable=SC2086
if ! verilator $sim_flags -f "dv/unit/$name/files.f" --top-module "tb_$name" -Mdir "$dir" \
    > "$dir/build.log" 2>&1; then
  tail -n 30 "$dir/build.log"
  echo "FAIL build error" > "$result"
  echo "== unit $name: FAIL (build)"
  exit 1
fi

echo "== unit $name: run, built in $((SECONDS - begin)) s"
begin=$SECONDS
# shellcheck disable=SC2086
timeout 900 "$dir/Vtb_$name" $run_flags "+corpus=$build/corpus" \
  "+verilator+coverage+file+$build/coverage/data/unit_$name.dat" > "$dir/run.log" 2>&1
status=$?
tail -n 5 "$dir/run.log"
if [ $status -eq 0 ] && grep -q "TEST PASSED" "$dir/run.log" \
    && ! grep -qE "TEST FAILED|%Error|%Fatal" "$dir/run.log"; then
  echo "PASS" > "$result"
  echo "== unit $name: PASS ($((SECONDS - begin)) s)"
elif [ $status -eq 124 ]; then
  echo "FAIL timeout, see $dir/run.log" > "$result"
  echo "== unit $name: FAIL (wall-clock time-out, log $dir/run.log)"
  exit 1
else
  echo "FAIL exit $status, see $dir/run.log" > "$result"
  echo "== unit $name: FAIL (exit $status, log $dir/run.log)"
  exit 1
fi
