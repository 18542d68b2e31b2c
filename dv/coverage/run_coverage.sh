#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL
set -u
cd "$(dirname "$0")/../.."

build=${1:-build/coverage}
target=90
exclusions=dv/coverage/exclusions.txt
plan=dv/coverage/cover_points.txt
data=$build/data
report=$build/report
mkdir -p "$report"
rm -rf "${report:?}"/*
failed=0
start=$(date +%s)

for tool in verilator_coverage awk; do
  if ! command -v "$tool" > /dev/null; then
    echo "== coverage: FAIL (tool $tool is not on PATH)"
    exit 1
  fi
done

# Resolve each exclusion to its current line before spending time on a run
# An exclusion names the exact source text rather than a line number, so that it cannot
# drift onto another line when the file is edited.
: > "$report/excluded.txt"
number=0
while IFS= read -r entry; do
  number=$((number + 1))
  case "$entry" in
    '' | '#'*) continue ;;
  esac
  IFS='|' read -r file text reason extra <<< "$entry"
  file=$(echo "$file" | sed -e 's/^ *//' -e 's/ *$//')
  text=$(echo "$text" | sed -e 's/^ *//' -e 's/ *$//')
  reason=$(echo "$reason" | sed -e 's/^ *//' -e 's/ *$//')
  if [ -z "$file" ] || [ -z "$text" ] || [ -z "$reason" ] || [ -n "$extra" ] || [ ! -f "$file" ]; then
    echo "$exclusions:$number: needs <file> | <source text> | <reason>, with an existing file"
    failed=1
    continue
  fi
  # A line that ends in begin takes its whole block with it
  matches=$(awk -v text="$text" '
    { line = $0; gsub(/^[ \t]+|[ \t]+$/, "", line) }
    depth > 0 {
      depth += gsub(/(^|[^A-Za-z_])begin([^A-Za-z_0-9]|$)/, "&", line)
      depth -= gsub(/(^|[^A-Za-z_])end([^A-Za-z_0-9]|$)/, "&", line)
      if (depth <= 0) print first "-" FNR
      next
    }
    line == text {
      if (line ~ /(^|[^A-Za-z_])begin$/) { first = FNR; depth = 1 }
      else print FNR "-" FNR
    }' "$file")
  if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
    echo "$exclusions:$number: text found $(echo "$matches" | grep -c .) times in $file, not once"
    failed=1
    continue
  fi
  echo "$file $matches $reason" >> "$report/excluded.txt"
done < "$exclusions"
if [ $failed -ne 0 ]; then
  echo "== coverage: FAIL (exclusion list)"
  exit 1
fi
echo "== coverage: $(wc -l < "$report/excluded.txt") exclusions"
sed 's/^/  excluded: /' "$report/excluded.txt"

# Check that every unit testbench and every top-level run left its data
echo "== coverage: data of make test in $data"
: > "$report/results.txt"
expected=()
for list in dv/unit/*/files.f; do
  expected+=("unit_$(basename "$(dirname "$list")")")
done
while read -r test seed rest; do
  if [ -z "${seed:-}" ] || [ -n "${rest:-}" ]; then
    echo "FAIL   unparsed line in dv/tb/tests.list: $test $seed $rest" >> "$report/results.txt"
    continue
  fi
  expected+=("top_${test}_$seed")
done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/tb/tests.list)
for entry in ${MACRO_TESTS:-}; do
  expected+=("top_macro_${entry%%:*}_${entry##*:}")
done
for name in "${expected[@]}"; do
  if [ -s "$data/$name.dat" ]; then
    echo "found  $name" >> "$report/results.txt"
  else
    echo "FAIL   $name left no coverage data" >> "$report/results.txt"
  fi
done
grep '^FAIL' "$report/results.txt"
echo "== coverage: $(grep -c '^found' "$report/results.txt") of ${#expected[@]} runs left data"
if grep -q "^FAIL" "$report/results.txt"; then
  failed=1
fi

# Merge the data files
mapfile -t files < <(find "$data" -name '*.dat' -size +0 | sort)
if [ ${#files[@]} -eq 0 ]; then
  echo "== coverage: FAIL (no coverage data)"
  exit 1
fi
echo "== coverage: merge ${#files[@]} data files"
verilator_coverage --write "$report/merged.dat" "${files[@]}" || exit 1
verilator_coverage --write-info "$report/coverage.info" "$report/merged.dat" || exit 1
verilator_coverage --annotate "$report/annotated" --annotate-min 1 "$report/merged.dat" \
  > /dev/null || exit 1

# Flatten the merged points to one tab-separated record each
# The RAM macro models under rtl/prim/asap7 stand in for PDK macros, so they are not scored.
tr '\001\002' '\t=' < "$report/merged.dat" | awk -F'\t' -v quote="'" '
  /^C / {
    file = ""; line = ""; column = ""; type = ""; name = ""; span = ""
    for (i = 2; i <= NF; i++) {
      split($i, pair, "=")
      if (pair[1] == "f") file = pair[2]
      else if (pair[1] == "l") line = pair[2]
      else if (pair[1] == "n") column = pair[2]
      else if (pair[1] == "t") type = pair[2]
      else if (pair[1] == "o") name = pair[2]
      else if (pair[1] == "S") span = pair[2]
    }
    split($NF, tail, quote " ")
    if (file ~ /^rtl\// && file !~ /^rtl\/prim\/asap7\//)
      print type "\t" file "\t" line "\t" column "\t" name "\t" span "\t" tail[2]
  }' > "$report/points.tsv"

# Score each RTL unit folder
# Points of one source line in several instances or parameter sets are added together. A line
# counts as hit when a line or branch point that spans it was hit. Each branch arm (if, else,
# case item, ternary side) is one branch, at the line where it starts.
awk -F'\t' -v target="$target" -v gaps="$report/gaps.txt" '
  FILENAME ~ /excluded\.txt$/ {
    split($0, word, " ")
    split(word[2], range, "-")
    for (n = range[1] + 0; n <= range[2] + 0; n++) excluded[word[1] ":" n] = 1
    next
  }
  $1 == "line" || $1 == "branch" {
    split($2, part, "/")
    unit = part[2]
    count = split($6, pieces, ",")
    for (i = 1; i <= count; i++) {
      first = pieces[i]; last = pieces[i]
      if (pieces[i] ~ /-/) { split(pieces[i], ends, "-"); first = ends[1]; last = ends[2] }
      for (n = first + 0; n <= last + 0; n++) {
        key = $2 ":" n
        if (key in excluded) continue
        units[unit] = 1
        lines[key] = unit
        if ($7 + 0 > 0) hit[key] = 1
      }
    }
    if ($1 == "branch" && !(($2 ":" $3) in excluded)) {
      units[unit] = 1
      arm = $2 ":" $3 ":" $4 ":" $5
      arms[arm] = unit
      if ($7 + 0 > 0) arm_hit[arm] = 1
    }
  }
  END {
    for (key in lines) {
      line_total[lines[key]]++
      if (key in hit) line_hit[lines[key]]++
      else print key " line" > gaps
    }
    for (arm in arms) {
      branches[arms[arm]]++
      if (arm in arm_hit) branches_hit[arms[arm]]++
      else {
        split(arm, field, ":")
        print field[1] ":" field[2] " branch " field[4] > gaps
      }
    }
    printf "%-10s %16s %8s %16s %8s  %s\n", "unit", "lines", "%", "branches", "%", "verdict"
    fflush()
    for (u in units) {
      lp = line_total[u] ? 100 * line_hit[u] / line_total[u] : 0
      bp = branches[u] ? 100 * branches_hit[u] / branches[u] : 100
      verdict = (lp >= target && bp >= target) ? "met" : "MISSED"
      if (verdict == "MISSED") missed = 1
      shown = branches[u] ? sprintf("%7.1f", bp) : sprintf("%7s", "-")
      printf "%-10s %7d / %-6d %7.1f %7d / %-6d %s  %s\n", u, line_hit[u], line_total[u], lp,
        branches_hit[u], branches[u], shown, verdict | "sort"
      all_lines += line_total[u]; all_hit += line_hit[u]
      all_branches += branches[u]; all_bhit += branches_hit[u]
    }
    close("sort")
    if (all_lines == 0) exit 1
    printf "%-10s %7d / %-6d %7.1f %7d / %-6d %7.1f\n", "total", all_hit, all_lines,
      100 * all_hit / all_lines, all_bhit, all_branches, 100 * all_bhit / all_branches
    exit missed
  }' "$report/excluded.txt" "$report/points.tsv" > "$report/summary.txt"
score=$?
touch "$report/gaps.txt"
sort -t: -k1,1 -k2,2n -o "$report/gaps.txt" "$report/gaps.txt"
echo "== coverage: lines and branches per unit (target $target%)"
cat "$report/summary.txt"
if [ $score -ne 0 ]; then
  failed=1
fi

# List the cover points and their hit counts
awk -F'\t' '$1 == "user" { count[$2 ":" $3 " " $5] += $7 }
  END { for (key in count) printf "%10d  %s\n", count[key], key }' "$report/points.tsv" \
  | sort -k2 > "$report/cover_points.txt"
points=$(wc -l < "$report/cover_points.txt")
unhit=$(awk '$1 == 0' "$report/cover_points.txt" | wc -l)
echo "== coverage: $points cover points in the RTL, $unhit never hit"
awk '$1 == 0 { print "  not hit: " $2 " " $3 }' "$report/cover_points.txt"
if [ "$points" -eq 0 ] || [ "$unhit" -ne 0 ]; then
  failed=1
fi

# Check every cover point of the test plan against the data
planned=0
while read -r module name rest; do
  case "$module" in
    '' | '#'*) continue ;;
  esac
  planned=$((planned + 1))
  hits=$(awk -v file="/$module.sv:" -v name="$name" \
    'index($2, file) && ($3 == name || $3 ~ ("[.]" name "$")) { sum += $1; seen = 1 }
     END { print seen ? sum : "missing" }' "$report/cover_points.txt")
  if [ -n "${rest:-}" ] || [ "$hits" = missing ] || [ "$hits" = 0 ]; then
    echo "  test plan: $module $name ${hits/missing/is not in the data}$([ "$hits" = 0 ] && echo " hits")"
    failed=1
  fi
done < "$plan"
echo "== coverage: $planned cover points in the test plan ($plan)"

echo "== coverage: report in $report, run time $(( $(date +%s) - start )) s"
if [ $failed -ne 0 ]; then
  echo "== coverage: FAIL"
  exit 1
fi
echo "== coverage: PASS"
