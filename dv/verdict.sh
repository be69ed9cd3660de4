#!/usr/bin/env bash
# Test run verdict
set -u

# Check the arguments
if test $# -lt 6; then
  echo "usage: dv/verdict.sh RESULT LABEL LIMIT BUILT LOG COMMAND [ARG..]" >&2
  exit 2
fi
result=$1 label=$2 limit=$3 built=$4 log=$5
shift 5

# Run the test, unless its build marker is missing
# A run passes only when it exits with 0, prints TEST PASSED and never prints
# TEST FAILED. Exit codes 124 and 137 come from timeout.
start=$(date +%s)
if test -e "$built"; then
  timeout --kill-after=10 "$limit" "$@" > "$log" 2>&1
  code=$?
  if test $code -eq 124 || test $code -eq 137; then why="timed out after $limit s"
  elif grep -q 'TEST FAILED' "$log"; then why="TEST FAILED"
  elif test $code -ne 0; then why="exit code $code"
  elif ! grep -q 'TEST PASSED' "$log"; then why="no verdict"
  else why=""; fi
else
  why="not built"
fi
time=$(( $(date +%s) - start ))

# Write the verdict
if test -z "$why"; then
  echo "PASS $label ($time s)" > "$result"
else
  echo "FAIL $label: $why ($log)" > "$result"
fi
cat "$result"
test -z "$why"
