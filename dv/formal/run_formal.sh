#!/usr/bin/env bash
# Run every formal proof and fail on any result other than PASS
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-$root/build/formal}
mkdir -p "$build" || exit 1
build=$(cd "$build" && pwd)
jobs=${FORMAL_JOBS:-$(nproc)}

# Allow each task half an hour of wall time, which leaves room for a 2-core machine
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

# List every task of every file, a file without tasks as one task named "-"
entries=()
for file in "${files[@]}"; do
  name=${file%.sby}
  tasks=$(sby --dumptasks "$file")
  if [ -z "$tasks" ]; then
    entries+=("$name -")
  else
    for task in $tasks; do
      entries+=("$name $task")
    done
  fi
done

# Start the longest proofs first, so that no long one is left alone at the end. The list
# holds the tasks of over 40 s of CPU time in a two-core run, longest first, and the others
# follow in file order.
first=("dma_wr ctx" "dma_rd_dict data" "dma_rd_sg data" "dma_wr ctx_done" "cmd_stream -"
  "dma_rd_sg walk" "cmd -" "dma_rd_sg lists" "dma_rd_sg progress" "dma_rd_sg walk_order"
  "dma_rd_sg ends" "dma_rd_stream data" "dma_rd_dict bursts" "dma_wr ctx_cover"
  "dma_rd_stream bursts" "dma_rd_dict ends" "dma_rd_dict flight" "dma_rd shape" "dma_rd progress"
  "dma_rd_stream ends")
declare -A known placed
for entry in "${entries[@]}"; do
  known[$entry]=1
done
ordered=()
for entry in "${first[@]}" "${entries[@]}"; do
  if [ -n "${known[$entry]:-}" ] && [ -z "${placed[$entry]:-}" ]; then
    ordered+=("$entry")
    placed[$entry]=1
  fi
done

# Run one task alone and record its verdict
run_task() {
  local name=$1 task=$2 dir verdict secs
  local args=()
  dir=$build/$name
  if [ "$task" != - ]; then
    dir=$build/${name}_$task
    args=("$task")
  fi
  echo "== formal ${dir##*/}: running"
  # Each task gets a work folder of its own through -d, so that tasks of one file running at
  # once do not share the status database that --prefix would give them
  timeout "$limit" sby -f -j 1 -d "$dir" "$name.sby" "${args[@]}" > "$dir.log" 2>&1
  if [ $? -eq 124 ]; then
    echo "== formal ${dir##*/}: FAIL (time-out after $limit s, log $dir.log)"
    echo FAIL > "$dir.verdict"
    return
  fi
  verdict=$(awk '{print $1; exit}' "$dir/status" 2> /dev/null)
  secs=$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" \
    2> /dev/null | head -n 1)
  if [ "$verdict" = "PASS" ]; then
    echo "== formal ${dir##*/}: PASS (${secs:-?} s)"
    echo PASS > "$dir.verdict"
  else
    echo "== formal ${dir##*/}: FAIL (${verdict:-no result}, log $dir/logfile.txt)"
    grep -h "Assert failed\|assertion\|ERROR" "$dir/logfile.txt" 2> /dev/null | head -n 5
    echo FAIL > "$dir.verdict"
  fi
}
export -f run_task
export build limit

echo "== formal: ${#ordered[@]} tasks of ${#files[@]} files, $jobs at a time"
start=$SECONDS
rm -f "$build"/*.verdict
printf '%s\n' "${ordered[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _

# Read every verdict, a missing one as a failure
failed=0
for entry in "${ordered[@]}"; do
  read -r name task <<< "$entry"
  label=$name
  [ "$task" != - ] && label=${name}_$task
  if [ "$(cat "$build/$label.verdict" 2> /dev/null)" != PASS ]; then
    failed=1
  fi
done

echo "formal: total $((SECONDS - start)) s"
if [ $failed -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"
