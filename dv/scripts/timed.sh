#!/usr/bin/env bash
# Timed make target
name=$1
shift
start=$(date +%s)
"$@"
status=$?
echo "== $name: $(( $(date +%s) - start )) s elapsed, $([ $status -eq 0 ] && echo passed || echo "failed (exit $status)")"
exit $status
