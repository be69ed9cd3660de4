#!/usr/bin/env bash
# Run the planted RTL faults of the mutation table
#
# Usage: dv/mutants/run.sh [ID..]   (from the repository root)
#
# UNITS="lk_txarb lk_sb" keeps the rows of those units. SIM and
# MUTANT_TIMEOUT (seconds per test run) pass on to make test. Each row is
# applied to its own copy of the tree under build/mutants and only the test
# that the row names is run there. A row is killed when that test prints
# TEST FAILED (its own check or the testbench's cycle watchdog) or exits with
# code 1 (an assertion, $error or $fatal). A build error, a wall-clock
# time-out, a crash or a run without a verdict is not a kill.
set -uo pipefail

table=dv/mutants/table.rst
out=${BUILD:-build}/mutants
timeout_s=${MUTANT_TIMEOUT:-600}
units=${UNITS:-}

test -f "$table" || { echo "mutants: $table missing"; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Read the rows as id, place, unit, kind, operator, old, new and test
awk '
  function flush() { if (n == 8) { for (i = 1; i <= 8; i++) printf "%s%s", f[i], (i < 8 ? "\t" : "\n") } n = 0 }
  /^   \* - / { flush(); n = 1; f[1] = substr($0, 8); next }
  n > 0 && /^     -( |$)/ { n++; f[n] = substr($0, 8); next }
  END { flush() }
' "$table" | sed -e 's/``//g' | tail -n +2 > "$out/rows.tsv"
test -s "$out/rows.tsv" || { echo "mutants: no rows in $table"; exit 1; }

# Copy the tree without build output
copy_tree() {
  rm -rf "$1" && mkdir -p "$1"
  tar --exclude=./build --exclude=./.git --exclude=./obj_dir -cf - . | tar -C "$1" -xf -
}

# Run one test in a tree and name the outcome
run_test() {
  local tree=$1 test=$2 results
  make -C "$tree" --no-print-directory test TESTS="$test" TEST_TIMEOUT="$timeout_s" > "$tree/mutant_test.log" 2>&1
  results=$(cat "$tree"/build/test/*.result 2>/dev/null)
  if grep -q -e ': TEST FAILED' -e ': exit code 1 ' <<< "$results"; then
    echo killed
  elif grep -q ': not built' <<< "$results"; then echo "not built"
  elif grep -q ': timed out' <<< "$results"; then echo timeout
  elif grep -q ': exit code' <<< "$results"; then echo crashed
  elif grep -q ': no verdict' <<< "$results"; then echo "no verdict"
  elif grep -q '^PASS' <<< "$results"; then echo survived
  else echo "not run"; fi
}

# Check each named test on the clean tree first
declare -A baseline
killed=0 survived=0 other=0 skipped=0
while IFS=$'\t' read -r id place unit kind operator old new test; do
  if test $# -gt 0 && ! printf '%s\n' "$@" | grep -qx "$id"; then continue; fi
  if test -n "$units" && ! printf '%s\n' $units | grep -qx "$unit"; then continue; fi
  file=${place%:*}
  line=${place##*:}

  case "$test" in
    equivalent* | waived*)
      echo "mutant $id $place $operator: $test"; skipped=$((skipped + 1)); continue ;;
    "")
      echo "mutant $id $place $operator: no test named"; other=$((other + 1)); continue ;;
  esac
  test_name=${test%% *}

  if test -z "${baseline[$test_name]:-}"; then
    echo "mutants: clean run of $test_name"
    copy_tree "$out/clean"
    baseline[$test_name]=$(run_test "$out/clean" "$test_name")
  fi
  if test "${baseline[$test_name]}" != survived; then
    echo "mutant $id $place $operator: $test_name fails on the clean tree (${baseline[$test_name]})"
    other=$((other + 1)); continue
  fi

  # Apply the fault to a copy
  tree=$out/$id
  copy_tree "$tree"
  if ! OLD="$old" NEW="$new" awk -v n="$line" '
      NR == n { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
                if (text != ENVIRON["OLD"]) exit 3
                match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; done = 1 }
      { print }
      END { if (!done) exit 3 }' "$file" > "$tree/$file.mutant"; then
    echo "mutant $id $place $operator: line gone"; other=$((other + 1)); continue
  fi
  mv "$tree/$file.mutant" "$tree/$file"

  echo "mutant $id $place $operator: running $test_name"
  outcome=$(run_test "$tree" "$test_name")
  echo "mutant $id $place $operator: $outcome"
  case "$outcome" in
    killed) killed=$((killed + 1)); rm -rf "$tree" ;;
    survived) survived=$((survived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done < "$out/rows.tsv"

echo "mutants: $killed killed, $survived survived, $other not decided, $skipped equivalent or waived"
test $((killed + survived + other)) -gt 0 || { echo "mutants: no row selected"; exit 1; }
test $((survived + other)) -eq 0
