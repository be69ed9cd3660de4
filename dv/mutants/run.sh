#!/usr/bin/env bash
# Planted fault runner
set -uo pipefail

# Read the options
# MUTANT_UNITS=listed keeps the units of dv/mutants/units.txt, and a list of
# unit names (lk_txarb lk_sb) keeps those. Arguments are row ids. A table
# given with --table is a scratch table, which need not be committed.
table=dv/mutants/table.rst
scratch=""
if test "${1:-}" = "--table"; then
  table=${2:?table path}
  scratch=yes
  shift 2
fi
ids=" $* "
units=${MUTANT_UNITS:-}
unit_list=dv/mutants/units.txt
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-600}
sim=${SIM:-sim}
root=$(pwd)
test -d rtl && test -f Makefile || { echo "mutants: run from the repository root"; exit 1; }

# Read the listed units and the tests that show each passes
declare -A unit_tests
if test "$units" = listed; then
  test -f "$unit_list" || { echo "mutants: $unit_list missing"; exit 1; }
  units=""
  while read -r unit tests; do
    test -f "rtl/$unit.v" || { echo "mutants: $unit_list names $unit, which has no rtl/$unit.v"; exit 1; }
    test -n "$tests" || { echo "mutants: $unit_list gives no test for $unit"; exit 1; }
    unit_tests[$unit]=$tests
    units="$units $unit"
  done < <(sed -e 's/#.*//' "$unit_list" | awk 'NF')
  if test -z "$units"; then
    echo "mutants: no unit is listed in $unit_list, so no mutant ran"
    exit 0
  fi
  echo "mutants: units listed as passing their own tests:$units"
fi

# Check that the table exists and is committed
test -f "$table" || { echo "mutants: $table missing"; exit 1; }
if test -n "$scratch"; then
  echo "mutants: scratch table $table, not a committed one"
elif ! git ls-files --error-unmatch "$table" > /dev/null 2>&1; then
  echo "mutants: $table is not committed (or this is not a git tree), so no row runs"; exit 1
elif ! git diff --quiet HEAD -- "$table"; then
  echo "mutants: $table has changes that are not committed, so no row runs"; exit 1
fi

# Prepare the scratch folder
out=${BUILD:-build}/mutants
rm -rf "$out" && mkdir -p "$out"
out=$(cd "$out" && pwd)

# Read the rows as id, place, unit, kind, operator, old, new, modules and test
awk '
  function flush() { if (n == 9) { for (i = 1; i <= 9; i++) printf "%s%s", f[i], (i < 9 ? "\t" : "\n") } n = 0 }
  /^   \* - / { flush(); n = 1; f[1] = substr($0, 8); next }
  n > 0 && /^     -( |$)/ { n++; f[n] = substr($0, 8); next }
  END { flush() }
' "$table" | sed -e 's/``//g' | tail -n +2 > "$out/rows.tsv"
test -s "$out/rows.tsv" || { echo "mutants: no rows in $table"; exit 1; }

# Check the waivers
waived=$(awk -F'\t' '$9 ~ /^waived/' "$out/rows.tsv" | wc -l)
if test "$waived" -gt 2; then
  echo "mutants: $waived rows are waived, at most two may be"; exit 1
fi

# Select the rows
awk -F'\t' -v ids="$ids" -v units=" $units " '
  (ids == "  " || index(ids, " " $1 " ")) && (units == "  " || index(units, " " $3 " "))
' "$out/rows.tsv" > "$out/selected.tsv"
for id in $ids; do
  awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$out/rows.tsv" || { echo "mutants: no row $id in $table"; exit 1; }
done
for unit in $units; do
  grep -q "$(printf '\t')$unit$(printf '\t')" "$out/selected.tsv" || echo "mutants: $unit has no row in $table"
done
test -s "$out/selected.tsv" || { echo "mutants: no row selected"; exit 1; }

# Find the statement of every selected row
# A place reads FILE below CONTEXT, and dv/mutants/place.pl finds the line
# that the context and the old text name. A row whose statement is not found
# exactly once is not decided, equivalent and waived rows included.
declare -A row_file row_line row_miss
while IFS=$'\t' read -r id place unit kind operator old new modules test; do
  file=${place%% below *}
  context=${place#* below }
  row_file[$id]=$file
  if test "$file below $context" != "$place" || test -z "$context" || [[ $file != rtl/*.v || $file == *[[:space:]]* ]]; then
    row_miss[$id]="place not in the form rtl/FILE.v below CONTEXT"; continue
  fi
  if ! test -f "$file"; then row_miss[$id]="$file missing"; continue; fi
  found=$(perl dv/mutants/place.pl find "$file" "$context" "$old")
  case $? in
    0) row_line[$id]=$found ;;
    1) row_miss[$id]="line gone, $found"; continue ;;
    *) row_miss[$id]="statement not found exactly once, $found"; continue ;;
  esac

  # Check the size of the row's test
  # A unit testbench whose file list ends in _m2.f is a two-module one.
  case $test in equivalent* | waived* | "") continue ;; esac
  if test "$modules" != 1 && test "$modules" != 2; then
    row_miss[$id]="modules is '$modules', not 1 or 2"; continue
  fi
  read -r name _ <<< "$test"
  if test "${name#unit-}" != "$name"; then
    size=$(awk -v unit="${name#unit-}" '$1 == unit && NF >= 5 { print ($3 ~ /_m2\.f$/) ? 2 : 1 }' <(grep -v '^#' dv/unit/list.txt))
    if test -n "$size" && test "$size" != "$modules"; then
      row_miss[$id]="$name is a testbench of MODULES=$size, not $modules"
    fi
  fi
done < "$out/selected.tsv"
echo "mutants: $(( ${#row_line[@]} )) of $(wc -l < "$out/selected.tsv") selected rows found in their files"

# Copy the tree without .git and build output
# The copy takes files that git tracks or does not ignore, including changes
# that are not committed, and never the scratch folder itself.
copy_tree() {
  local skip=${out#"$root"/}
  rm -rf "$1" && mkdir -p "$1"
  git ls-files -co --exclude-standard | grep -v -e "^$skip/" -e '^build/' |
    tar --ignore-failed-read -cf - -T - 2> /dev/null | tar -C "$1" -xf -
}

# Run one test in a tree and name the outcome
# A test is named unit-NAME for a unit testbench, or by its name in the test
# list of its size, with an optional seed. A unit testbench has its own size
# and runs as make test MODULES=1 runs it. The sub-make gets no flags of this
# make.
run_test() {
  local tree=$1 name=$2 seed=${3:-} modules=${4:-1} results select
  if test "${name#unit-}" != "$name"; then select="UNITS=${name#unit-} TESTS="; modules=1
  else select="TESTS=$name UNITS="; fi
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES make -C "$tree" --no-print-directory test MODULES="$modules" \
    BUILD=build SIM="$sim" TEST_JOBS=1 TEST_TIMEOUT="$limit" SEED="$seed" $select > "$tree/test.log" 2>&1
  name_outcome "$tree"/build/test/*.result "$tree"/build/test-m2/*.result
}

# Name the outcome of a set of result files
name_outcome() {
  local results
  results=$(cat "$@" 2> /dev/null)
  if grep -q -e ': TEST FAILED' -e ': exit code 1 ' <<< "$results"; then echo failed
  elif grep -q ': not in ' <<< "$results"; then echo "unknown test"
  elif grep -q ': not built' <<< "$results"; then echo "not built"
  elif grep -q ': timed out' <<< "$results"; then echo "timed out"
  elif grep -q ': exit code' <<< "$results"; then echo crashed
  elif grep -q ': no verdict' <<< "$results"; then echo "no verdict"
  elif grep -q '^PASS' <<< "$results"; then echo passed
  else echo "no result"; fi
}

# Name the clean run of a test of a given size
# A unit testbench and a one-module test keep their names, and a two-module
# top-level test is named with an m2- prefix.
clean_key() {
  local name=$1 seed=${2:-} modules=${3:-1}
  if test "${name#unit-}" = "$name" && test "$modules" = 2; then name=m2-$name; fi
  echo "$name${seed:+.$seed}"
}

# Run one clean test
run_clean() {
  local key=$1 name=$2 seed=${3:-} modules=${4:-1} outcome
  outcome=$(run_test "$out/clean-$key" "$name" "$seed" "$modules" 2> /dev/null || true)
  echo "$outcome" > "$out/clean-$key.outcome"
}

# Apply one row to a copy and run its test
# The copy's line must hold the old text exactly, apart from indentation,
# and the mutant must differ from it in that line alone.
run_row() {
  local id=$1 file=$2 line=$3 operator=$4 old=$5 new=$6 name=$7 seed=${8:-} modules=${9:-1}
  local tree=$out/$id start outcome text detail=""
  start=$(date +%s)

  # Check the line in a copy
  copy_tree "$tree"
  text=$(sed -n "${line}p" "$tree/$file" 2> /dev/null)
  text=${text#"${text%%[![:space:]]*}"}

  # Apply the fault and run the test
  if test "$text" != "$old"; then
    outcome="not decided"
    detail="line $line of the copy does not hold the old text"
  elif ! NEW="$new" awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
      "$tree/$file" > "$tree/$file.mutant" ||
    test "$(diff "$tree/$file" "$tree/$file.mutant" | grep -c '^[<>]')" != 2 ||
    test "$(diff "$tree/$file" "$tree/$file.mutant" | head -n 1)" != "${line}c${line}"; then
    outcome="not decided"
    detail="the mutant does not change line $line alone"
  else
    mv "$tree/$file.mutant" "$tree/$file"
    outcome=$(run_test "$tree" "$name" "$seed" "$modules")
    case $outcome in
      failed) outcome=killed
              detail=$(cat "$tree"/build/test/*.result "$tree"/build/test-m2/*.result 2> /dev/null |
                sed -n 's/^FAIL [^:]*: \(.*\) (.*/\1/p' | head -n 1) ;;
      passed) outcome=survived ;;
    esac
  fi
  echo "$outcome" > "$out/$id.outcome"
  test "$outcome" != killed || rm -rf "$tree"

  # Report progress
  test "$outcome" = killed && outcome="killed by" || outcome="$outcome,"
  echo "mutants: [$(ls "$out" | grep -c '^[0-9]*\.outcome$') of $ROWS] row $id $file:$line $operator:" \
    "$outcome $name${seed:+ $seed}$(test "$modules" = 1 || echo " MODULES=$modules")${detail:+ ($detail)}, $(( $(date +%s) - start )) s"
}

export -f copy_tree run_test name_outcome clean_key run_clean run_row
export out root sim limit

# Share the cores among the unit testbench builds of the rows that run at once
export UNIT_BUILD_JOBS=${UNIT_BUILD_JOBS:-$(( ($(nproc) + jobs - 1) / jobs ))}

# List the clean runs: the test of every row, and the tests of each listed unit
# A row's unit testbench seed that a listed unit already runs among all of its
# listed seeds is read from that run, so the testbench is not built twice.
declare -A listed_runs taken_from
for unit in "${!unit_tests[@]}"; do
  for name in ${unit_tests[$unit]}; do listed_runs[$name]=1; done
done
: > "$out/clean.tsv"
for name in "${!listed_runs[@]}"; do printf '%s\t%s\t\t1\n' "$name" "$name" >> "$out/clean.tsv"; done
while IFS=$'\t' read -r id place unit kind operator old new modules test; do
  case $test in equivalent* | waived* | "") continue ;; esac
  test -z "${row_miss[$id]:-}" || continue
  read -r name seed _ <<< "$test"
  [[ $seed =~ ^[0-9]+$ ]] || seed=""
  if test -n "$seed" && test -n "${listed_runs[$name]:-}" &&
    awk -v unit="${name#unit-}" -v seed="$seed" '
      $1 == unit && NF >= 5 { for (i = 5; i <= NF; i++) if ($i == seed) found = 1 }
      END { exit !found }' <(grep -v '^#' dv/unit/list.txt); then
    taken_from[$name.$seed]=$name
    continue
  fi
  printf '%s\t%s\t%s\t%s\n' "$(clean_key "$name" "$seed" "$modules")" "$name" "$seed" "$modules" >> "$out/clean.tsv"
done < "$out/selected.tsv"
sort -u -o "$out/clean.tsv" "$out/clean.tsv"

# Run the clean tests in parallel
echo "mutants: $(wc -l < "$out/clean.tsv") tests on the clean tree, $jobs at a time"
while IFS=$'\t' read -r key name seed modules; do copy_tree "$out/clean-$key"; done < "$out/clean.tsv"
tr '\t' '\n' < "$out/clean.tsv" | sed 's/^$/-/' | xargs -r -d '\n' -n 4 -P "$jobs" \
  bash -c 'run_clean "$1" "$2" "${3#-}" "$4"; echo "mutants: clean tree, $1: $(cat "$out/clean-$1.outcome")"' _
declare -A clean
while IFS=$'\t' read -r key name seed modules; do
  clean[$key]=$(cat "$out/clean-$key.outcome" 2> /dev/null || echo "no result")
done < "$out/clean.tsv"
for key in "${!taken_from[@]}"; do
  clean[$key]=$(name_outcome "$out/clean-${taken_from[$key]}/build/test/$key.result")
  echo "mutants: clean tree, $key: ${clean[$key]}, from the run of ${taken_from[$key]}"
done

# Hold back the rows whose test or unit fails on the clean tree
killed=0 survived=0 other=0 skipped=0
: > "$out/runs.tsv"
while IFS=$'\t' read -r id place unit kind operator old new modules test; do
  where=${row_file[$id]}${row_line[$id]:+:${row_line[$id]}}
  if test -n "${row_miss[$id]:-}"; then
    echo "mutants: row $id $where $operator: not decided, ${row_miss[$id]}"; other=$((other + 1)); continue
  fi
  case $test in
    equivalent?* | waived?*)
      echo "mutants: row $id $where $operator: $test"; skipped=$((skipped + 1)); continue ;;
    equivalent | waived)
      echo "mutants: row $id $where $operator: $test without a reason"; other=$((other + 1)); continue ;;
    "")
      echo "mutants: row $id $where $operator: no test named in the table"; other=$((other + 1)); continue ;;
  esac
  read -r name seed _ <<< "$test"
  [[ $seed =~ ^[0-9]+$ ]] || seed=""
  held=""
  for check in ${unit_tests[$unit]:-} "$(clean_key "$name" "$seed" "$modules")"; do
    test "${clean[$check]:-no result}" = passed || held="$held $check (${clean[$check]:-no result})"
  done
  if test -n "$held"; then
    echo "mutants: row $id $where $operator: not run, fails on the clean tree:$held"; other=$((other + 1)); continue
  fi
  printf '%s\n' "$id" "${row_file[$id]}" "${row_line[$id]}" "$operator" "$old" "$new" "$name" "${seed:--}" "$modules" >> "$out/runs.tsv"
done < "$out/selected.tsv"

# Run the rows in parallel
rows=$(( $(wc -l < "$out/runs.tsv") / 9 ))
export ROWS=$rows
echo "mutants: $rows rows to run, $jobs at a time, results in $out"
xargs -r -d '\n' -n 9 -P "$jobs" bash -c 'run_row "$1" "$2" "$3" "$4" "$5" "$6" "$7" "${8#-}" "$9"' _ < "$out/runs.tsv"

# Count the outcomes
for file in "$out"/[0-9]*.outcome; do
  test -f "$file" || continue
  case $(cat "$file") in
    killed*) killed=$((killed + 1)) ;;
    survived*) survived=$((survived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
ran=$(ls "$out" | grep -c '^[0-9]*\.outcome$')
test "$ran" -eq "$rows" || { echo "mutants: $((rows - ran)) rows left no outcome"; other=$((other + rows - ran)); }
echo "mutants: $killed killed, $survived survived, $other not decided, $skipped equivalent or waived"
test $((survived + other)) -eq 0
