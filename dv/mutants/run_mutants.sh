#!/usr/bin/env bash
# Mutant run
set -u
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waivers.tsv
parallel=${MUTANT_PARALLEL:-$(nproc)}
jobs=${MUTANT_JOBS:-2}
only=${MUTANT_ONLY:-}
out=build/mutants
root=$(pwd)
start=$(date +%s)

# Mutant builds compile the C++ without optimization, because a build takes far longer than
# the test. The C++ is joined into four files, because a fault often changes the model header
# that every file includes, and each small file would then load the large precompiled header
# again. ccache still reuses every file that the fault leaves alone.
sim_flags="--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal
  -Irtl/include -Idv/tb -Idv/model -O2 -j $jobs -LDFLAGS -lz --output-groups 4 -CFLAGS -O0"
run_flags="+verilator+rand+reset+2 +verilator+seed+1"

# A test is stopped at its first failing check, so a killed mutant does not run to the end
stop_pattern='^(ERROR|FAIL)|\] FAIL |TEST FAILED|%Error|%Fatal'

echo "== mutants: table $table, $parallel rows at a time"
for tool in verilator python3 eqy stdbuf; do
  if ! command -v "$tool" > /dev/null; then
    echo "mutants: FAIL (tool $tool is not on PATH)"
    exit 1
  fi
done
if [ ! -f "$table" ] || [ ! -f build/corpus/manifest.txt ]; then
  echo "mutants: FAIL (table $table or corpus build/corpus is missing)"
  exit 1
fi

# Share compiled objects between the builds when ccache is there
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$root/build/ccache CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  echo "mutants: compiling through ccache in build/ccache"
else
  echo "mutants: ccache is not on PATH, every build compiles from scratch"
fi

# Check the table
mkdir -p "$out"
rm -rf "${out:?}"/rows
if [ "${MUTANT_KEEP_BASELINE:-0}" = 1 ]; then
  echo "mutants: keeping the baseline verdicts of the last run in $out/base"
else
  rm -rf "${out:?}"/base
fi
mkdir -p "$out/rows" "$out/base"
bad=0
: > "$out/rows.tsv"
while IFS= read -r entry; do
  case "$entry" in
    '' | '#'*) continue ;;
  esac
  IFS=$'\t' read -r id unit file line kind old new test extra <<< "$entry"
  if [ -z "${test:-}" ] || [ -n "${extra:-}" ] || ! [[ $id =~ ^M[0-9]+$ ]] \
      || ! [[ $line =~ ^[0-9]+$ ]] || ! [[ $test =~ ^(unit|top):[A-Za-z0-9_]+$ ]]; then
    echo "mutants: unparsed row: $entry"
    bad=1
    continue
  fi
  if grep -q "^$id"$'\t' "$out/rows.tsv"; then
    echo "mutants: $id appears twice"
    bad=1
  fi
  if [ -z "$only" ] || [[ " $only " == *" $id "* ]]; then
    printf '%s\n' "$entry" >> "$out/rows.tsv"
  fi
done < "$table"

# Check the waivers: at most two, each for a row of the table and with its reason
waived=()
if [ -f "$waivers" ]; then
  while IFS= read -r entry; do
    case "$entry" in
      '' | '#'*) continue ;;
    esac
    IFS=$'\t' read -r id reason extra <<< "$entry"
    if [ -z "${reason:-}" ] || [ -n "${extra:-}" ] || ! grep -q "^$id"$'\t' "$table"; then
      echo "mutants: waiver needs <row id> <tab> <reason>, for a row of the table: $entry"
      bad=1
      continue
    fi
    waived+=("$id")
  done < "$waivers"
fi
if [ ${#waived[@]} -gt 2 ]; then
  echo "mutants: ${#waived[@]} rows waived, at most two are allowed"
  bad=1
fi
if [ $bad -ne 0 ]; then
  echo "mutants: FAIL (table or waivers)"
  exit 1
fi
rows=$(wc -l < "$out/rows.tsv")
if [ "$rows" -eq 0 ]; then
  echo "mutants: FAIL (no rows to run)"
  exit 1
fi
if [ -n "$only" ]; then
  echo "mutants: running only $only, so this is not a full run"
fi

# Build one testbench, unit or top, in the tree given, into <tree>/<dir>/V<module>
build() {
  local tree=$1 test=$2 dir=$3
  local list=dv/unit/${test#*:}/files.f
  [ "${test%%:*}" = top ] && list=dv/tb/files.f
  mkdir -p "$tree/$(dirname "$dir")"
  # shellcheck disable=SC2086
  (cd "$tree" && CCACHE_BASEDIR=$(pwd) verilator $sim_flags -f "$list" \
    --top-module "$(module_of "$test")" -Mdir "$dir") > "$tree/$dir.log" 2>&1
}

# Testbench module of a test
module_of() {
  if [ "${1%%:*}" = top ]; then
    echo tb_top
  else
    echo "tb_${1#*:}"
  fi
}

# Seed of a top-level test, the first one listed for it in the regression
seed_of() {
  sed -e 's/#.*//' dv/tb/tests.list | awk -v name="${1#*:}" '$1 == name { print $2; exit }'
}

# Run one test until it ends or fails its first check, and print its verdict
simulate() {
  local binary=$1 log=$2 test=$3 limit=3600 args=("+corpus=$root/build/corpus") pid status
  if [ "${test%%:*}" = top ]; then
    args+=("+TEST=${test#*:}" "+SEED=$(seed_of "$test")")
  fi
  # Line-buffer the output, because a test that goes on after its first error would otherwise
  # hold that line in the buffer and run to its end before the stop sees it
  # shellcheck disable=SC2086
  timeout "$limit" stdbuf -oL "$binary" $run_flags "${args[@]}" > "$log" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    if grep -qE "$stop_pattern" "$log" 2> /dev/null; then
      kill "$pid" 2> /dev/null
      break
    fi
    sleep 2
  done
  wait "$pid"
  status=$?
  if grep -qE "$stop_pattern" "$log"; then
    echo "FAILED $(grep -m 1 -E "$stop_pattern" "$log" | cut -c 1-120)"
  elif [ $status -eq 124 ]; then
    echo "TIMEOUT after $limit s"
  elif [[ " 129 130 137 143 " == *" $status "* ]]; then
    # A hang-up, interrupt, kill or terminate came from outside the test, so it is no verdict
    echo "STOPPED by signal $((status - 128))"
  elif [ $status -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    echo "PASSED"
  else
    echo "FAILED exit $status, no failing check in the log"
  fi
}

# Run tests on the unchanged RTL, so that a kill means the fault was seen. The top-level tests
# share one build, which also fills the cache for the mutant builds.
baseline() {
  local test dir=build/mutants/base/top built=1 result begin=$(date +%s)
  if [ "${1%%:*}" = unit ]; then
    dir=build/mutants/base/${1#*:}
  fi
  if ! build "$root" "$1" "$dir"; then
    built=0
  fi
  echo "== mutants: baseline build of ${dir##*/} done ($(( $(date +%s) - begin )) s)"
  for test in "$@"; do
    result="BUILD failed, see $dir.log"
    begin=$(date +%s)
    if [ $built -eq 1 ]; then
      result=$(simulate "$root/$dir/V$(module_of "$test")" "$out/base/$test.log" "$test")
    fi
    echo "$test $result" > "$out/base/$test.verdict"
    echo "== mutants: baseline $test $result ($(( $(date +%s) - begin )) s)"
  done
}

# Apply one row to a copy of the tree and run its test or its proof
run_row() {
  local id=$1 file=$3 line=$4 old=$6 new=$7 test=$8
  local copy=$out/rows/$id base result verdict begin built=0
  begin=$(date +%s)
  echo "== mutants: $id start, $test"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" -cf - rtl dv | tar -C "$copy" -xf -
  if ! python3 dv/mutants/apply_mutant.py "$copy/$file" "$line" "$old" "$new" > "$copy/apply.log" 2>&1; then
    verdict="GONE $(cat "$copy/apply.log")"
  else
    base=$(cut -d' ' -f2- "$out/base/$test.verdict" 2> /dev/null)
    if [ "$base" != PASSED ]; then
      verdict="NOTRUN $test does not pass on the unchanged RTL ($base)"
    elif ! build "$copy" "$test" build/sim; then
      verdict="NOTRUN does not build, see $copy/build/sim.log"
    else
      built=$(( $(date +%s) - begin ))
      result=$(simulate "$copy/build/sim/V$(module_of "$test")" "$copy/run.log" "$test")
      case "$result" in
        PASSED) verdict="SURVIVED $test passed" ;;
        FAILED*) verdict="KILLED $test: ${result#FAILED }" ;;
        TIMEOUT*) verdict="NOTRUN $test wall-clock time-out, which is not a kill" ;;
        STOPPED*) verdict="NOTRUN $test stopped by signal ${result##* }, which is not a kill" ;;
      esac
    fi
  fi

  # Try the equivalence proof of a survivor
  if [[ $verdict == SURVIVED* ]] && [ -f "dv/mutants/eqy/$id.eqy" ]; then
    ln -s "$root" "$copy/gold"
    sed 's#^rtl/#gold/rtl/#' rtl/abz_top.f > "$copy/gold.f"
    if (cd "$copy" && timeout 1800 eqy -f "$root/dv/mutants/eqy/$id.eqy" -d eqy -j "$jobs") \
        > "$copy/eqy.log" 2>&1; then
      verdict="EQUIVALENT $test passed and dv/mutants/eqy/$id.eqy proved the mutant equivalent"
    elif grep -q "partitions not equivalent" "$copy/eqy.log"; then
      verdict="SURVIVED $test passed and eqy found a difference, see $copy/eqy.log"
    else
      verdict="NOTRUN $test passed and eqy did not decide, see $copy/eqy.log"
    fi
  fi
  echo "$id $verdict ($(( $(date +%s) - begin )) s, $built s to build)" > "$out/rows/$id.verdict"
  if [[ $verdict == KILLED* || $verdict == EQUIVALENT* ]]; then
    rm -rf "$copy"
  fi
  echo "== mutants: $(find "$out/rows" -name '*.verdict' | wc -l)/$rows $(cat "$out/rows/$id.verdict")"
}

export -f build module_of seed_of simulate baseline run_row
export out root sim_flags run_flags stop_pattern jobs rows

# Start the baselines, the top-level tests on one shared build that also fills the cache. The
# tests with the most rows go first, so that those rows can start early.
mapfile -t top_tests < <(cut -f8 "$out/rows.tsv" | grep '^top:' | sort | uniq -c \
  | sort -k1,1nr -k2,2 | awk '{print $2}')
mapfile -t unit_tests < <(cut -f8 "$out/rows.tsv" | grep '^unit:' | sort | uniq -c \
  | sort -k1,1nr -k2,2 | awk '{print $2}')
echo "== mutants: baseline of $(( ${#top_tests[@]} + ${#unit_tests[@]} )) tests and $rows rows"
mapfile -t top_tests < <(for test in "${top_tests[@]}"; do
  [ -f "$out/base/$test.verdict" ] || echo "$test"
done)
mapfile -t unit_tests < <(for test in "${unit_tests[@]}"; do
  [ -f "$out/base/$test.verdict" ] || echo "$test"
done)
if [ ${#top_tests[@]} -gt 0 ]; then
  baseline "${top_tests[@]}" &
fi
for test in "${unit_tests[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  baseline "$test" &
done

# Start each row once its test has passed unchanged and a slot is free. Rows with an
# equivalence proof or a waiver take a free slot first, because their test runs to its end
# (an inflate row takes about 500 s with its proof). The top-level rows, whose builds are the
# longest, come next, so none is left to run alone at the end.
passing=()
top_rows=()
unit_rows=()
while IFS= read -r entry; do
  id=${entry%%$'\t'*}
  if [ -f "dv/mutants/eqy/$id.eqy" ] || [[ " ${waived[*]} " == *" $id "* ]]; then
    passing+=("$entry")
  elif [[ ${entry##*$'\t'} == top:* ]]; then
    top_rows+=("$entry")
  else
    unit_rows+=("$entry")
  fi
done < "$out/rows.tsv"
pending=("${passing[@]}" "${top_rows[@]}" "${unit_rows[@]}")
while [ ${#pending[@]} -gt 0 ]; do
  waiting=()
  for entry in "${pending[@]}"; do
    test=${entry##*$'\t'}
    if [ -f "$out/base/$test.verdict" ] && [ "$(jobs -rp | wc -l)" -lt "$parallel" ]; then
      IFS=$'\t' read -r -a fields <<< "$entry"
      run_row "${fields[@]}" &
    else
      waiting+=("$entry")
    fi
  done
  pending=("${waiting[@]}")

  # Wake as soon as a row ends when every slot is taken, and poll for baselines otherwise
  if [ ${#pending[@]} -gt 0 ]; then
    if [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; then
      wait -n
    else
      sleep 5
    fi
  fi
done
wait

# Count the verdicts
killed=0
survived=0
waived_count=0
notrun=0
equivalent=0
while IFS=$'\t' read -r id _; do
  verdict=$(cat "$out/rows/$id.verdict" 2> /dev/null || echo "$id NOTRUN no verdict written")
  state=$(cut -d' ' -f2 <<< "$verdict")
  case "$state" in
    KILLED) killed=$((killed + 1)) ;;
    EQUIVALENT) equivalent=$((equivalent + 1)) ;;
    SURVIVED)
      if [[ " ${waived[*]} " == *" $id "* ]]; then
        waived_count=$((waived_count + 1))
        echo "waived: $id, $(grep "^$id"$'\t' "$waivers" | cut -f2)"
      else
        survived=$((survived + 1))
        echo "survived: $verdict"
      fi ;;
    *)
      notrun=$((notrun + 1))
      echo "did not run: $verdict" ;;
  esac
done < "$out/rows.tsv"

echo "== mutants: run time $(( $(date +%s) - start )) s, verdicts in $out/rows"
echo "mutants: $killed killed, $survived survived, $waived_count waived, $notrun did not run, $equivalent proved equivalent"
[ "$survived" -eq 0 ] && [ "$notrun" -eq 0 ]
