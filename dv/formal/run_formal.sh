#!/usr/bin/env bash
# Run every formal proof and fail on any result other than PASS
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-$root/build/formal}
mkdir -p "$build" || exit 1
build=$(cd "$build" && pwd)
jobs=${FORMAL_JOBS:-$(nproc)}

# Allow each file half an hour of wall time, which leaves room for a 2-core machine
limit=${FORMAL_TIMEOUT:-1800}

# Check the tools before starting
for tool in sby yosys yosys-abc yosys-smtbmc; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAIL, $tool not found"
    exit 1
  fi
done

cd "$root/dv/formal" || exit 1
shopt -s nullglob
files=(*.sby)
if [ ${#files[@]} -eq 0 ]; then
  echo "formal: FAIL, no .sby files in dv/formal"
  exit 1
fi

failed=0
start=$SECONDS
for file in "${files[@]}"; do
  name=${file%.sby}
  tasks=$(sby --dumptasks "$file" | tr '\n' ' ' | sed 's/ *$//')

  # Run all tasks of the file in parallel
  echo "== formal $name: running ${tasks:-default task}"
  timeout "$limit" sby -f -j "$jobs" --prefix "$build/$name" "$file" > "$build/$name.log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo "== formal $name: FAIL (time-out after $limit s, log $build/$name.log)"
    failed=1
  fi

  # Read the verdict of every task
  if [ -z "$tasks" ]; then
    dirs=("$build/$name")
  else
    dirs=()
    for task in $tasks; do
      dirs+=("$build/${name}_$task")
    done
  fi
  for dir in "${dirs[@]}"; do
    label=$(basename "$dir")
    verdict=$(awk '{print $1; exit}' "$dir/status" 2> /dev/null)
    secs=$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" \
      2> /dev/null | head -n 1)
    if [ "$verdict" = "PASS" ]; then
      echo "== formal $label: PASS (${secs:-?} s)"
    else
      echo "== formal $label: FAIL (${verdict:-no result}, log $dir/logfile.txt)"
      grep -h "Assert failed\|assertion\|ERROR" "$dir/logfile.txt" 2> /dev/null | head -n 5
      failed=1
    fi
  done
done

echo "formal: total $((SECONDS - start)) s"
if [ $failed -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"
