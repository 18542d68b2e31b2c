#!/usr/bin/env bash
# Apply each mutant to a copy of the tree and run the test that should catch it
set -u
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waivers.tsv
parallel=${MUTANT_PARALLEL:-4}
root=$(pwd)
out=build/mutants
mkdir -p "$out"

if [ ! -f "$table" ]; then
  echo "mutants: table $table is missing"
  exit 1
fi

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  mkdir -p "$copy/build"
  [ -d "$root/build/corpus" ] && ln -s "$root/build/corpus" "$copy/build/corpus"
  if ! python3 dv/mutants/apply_mutant.py "$copy/$file" "$line" "$old" "$new"; then
    echo "$id GONE line no longer holds the old text" > "$out/$id.verdict"
    return
  fi
  local sim="--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal"
  sim="$sim -Irtl/include -Idv/tb -Idv/model -O2 -j 2 -LDFLAGS -lz"
  local runf="+verilator+rand+reset+2 +verilator+seed+1"
  local kind=${test%%:*} name=${test#*:} result
  if [ "$kind" = unit ]; then
    (cd "$copy" && dv/scripts/run_unit.sh "$name" build "$sim" "$runf") > "$out/$id.log" 2>&1
    result=$(head -n 1 "$copy/build/results/unit.$name" 2>/dev/null)
  else
    (cd "$copy" && dv/scripts/run_top.sh build "$sim" "$runf" "$name:1") > "$out/$id.log" 2>&1
    result=$(head -n 1 "$copy/build/results/top.$name.1" 2>/dev/null)
  fi
  case "$result" in
    PASS) echo "$id SURVIVED $test" > "$out/$id.verdict" ;;
    "FAIL build error") echo "$id NOBUILD $test" > "$out/$id.verdict" ;;
    "FAIL timeout"*) echo "$id TIMEOUT $test" > "$out/$id.verdict" ;;
    FAIL*) echo "$id KILLED $test" > "$out/$id.verdict" ;;
    *) echo "$id NORESULT $test" > "$out/$id.verdict" ;;
  esac
  rm -rf "$copy"
}
export -f run_one
export out root

echo "== mutants: $(grep -vc '^#' "$table") rows, $parallel at a time"
grep -v '^#' "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$parallel" bash -c 'run_one "$0" "$@"; cat "$out/$0.verdict"' 

killed=0
survived=0
other=0
for verdict in "$out"/*.verdict; do
  read -r id state test < "$verdict"
  case "$state" in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED)
      if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
        echo "waived: $id ($(grep "^$id"$'\t' "$waivers" | cut -f2))"
        killed=$((killed + 1))
      else
        survived=$((survived + 1))
        echo "survivor: $id $test"
      fi ;;
    *) other=$((other + 1)); echo "not run: $id $state" ;;
  esac
done
echo "mutants: $killed killed or waived, $survived survived, $other did not run"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
