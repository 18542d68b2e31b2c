#!/usr/bin/env bash
# Summarize test results against the known-issues list
set -u
results=$1
known_list=$2
passed=0
failed=0
known=0

echo "== summary"
for file in "$results"/*; do
  [ -e "$file" ] || continue
  name=$(basename "$file")
  verdict=$(head -n 1 "$file")
  if [ "$verdict" = "PASS" ]; then
    passed=$((passed + 1))
    if grep -qF "\`test:$name\`" "$known_list"; then
      echo "PASS   $name (listed as a known issue; the entry can be removed)"
    else
      echo "PASS   $name"
    fi
  elif grep -qF "\`test:$name\`" "$known_list"; then
    known=$((known + 1))
    echo "KNOWN  $name: $verdict"
  else
    failed=$((failed + 1))
    echo "FAIL   $name: $verdict"
  fi
done

echo "$known known failures, each listed in $known_list"
echo "$passed passed, $failed failed"
if [ $((passed + failed + known)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
[ $failed -eq 0 ]
