#!/usr/bin/env bash
# Equivalence proofs of mutation table rows
set -uo pipefail

# Read the options
# Each row id names a proof script dv/mutants/equiv/row-ID.eqy. The script
# reads the clean design from gold/rtl and the mutated one from gate/rtl.
test -d rtl || { echo "prove: run from the repository root"; exit 1; }
test $# -gt 0 || { echo "usage: dv/mutants/prove.sh ID.."; exit 2; }
table=dv/mutants/table.rst
limit=${PROVE_TIMEOUT:-1800}
jobs=${PROVE_JOBS:-1}
out=${BUILD:-build}/prove
mkdir -p "$out"
out=$(cd "$out" && pwd)
root=$(pwd)

# Read the rows as id, place, old and new
rows=$(awk '
  function flush() { if (n == 9) { printf "%s\t%s\t%s\t%s\n", f[1], f[2], f[6], f[7] } n = 0 }
  /^   \* - / { flush(); n = 1; f[1] = substr($0, 8); next }
  n > 0 && /^     -( |$)/ { n++; f[n] = substr($0, 8); next }
  END { flush() }
' "$table" | sed -e 's/``//g' | tail -n +2)

failed=0
for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' <<< "$rows")
  script=dv/mutants/equiv/row-$id.eqy
  if test -z "$row"; then echo "prove: no row $id in $table"; failed=$((failed + 1)); continue; fi
  if ! test -f "$script"; then echo "prove: row $id has no $script"; failed=$((failed + 1)); continue; fi
  IFS=$'\t' read -r _ place old new <<< "$row"
  file=${place%% below *}
  context=${place#* below }
  if test "$file below $context" != "$place" || test -z "$context" || [[ $file != rtl/*.v || $file == *[[:space:]]* ]]; then
    echo "prove: row $id: place not in the form rtl/FILE.v below CONTEXT"; failed=$((failed + 1)); continue
  fi

  # Find the statement by its context and old text
  if ! test -f "$file"; then echo "prove: row $id: $file missing"; failed=$((failed + 1)); continue; fi
  if ! line=$(perl dv/mutants/place.pl find "$file" "$context" "$old"); then
    echo "prove: row $id: not proved, $line"; failed=$((failed + 1)); continue
  fi

  # Copy the design twice and mutate the second copy
  # The line must hold the old text exactly, apart from indentation, and the
  # mutant must differ in that line alone.
  work=$out/row-$id
  rm -rf "$work" && mkdir -p "$work/gold" "$work/gate"
  cp -r rtl "$work/gold/" && cp -r rtl "$work/gate/" && cp -r dv/mutants/equiv "$work/"
  text=$(sed -n "${line}p" "$work/gold/$file")
  text=${text#"${text%%[![:space:]]*}"}
  if test "$text" != "$old"; then
    echo "prove: row $id: line $line of $file does not hold the old text"; failed=$((failed + 1)); continue
  fi
  NEW="$new" awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file" > "$work/gate/$file"
  if test "$(diff "$work/gold/$file" "$work/gate/$file" | grep -c '^[<>]')" != 2 ||
     test "$(diff "$work/gold/$file" "$work/gate/$file" | head -n 1)" != "${line}c${line}"; then
    echo "prove: row $id: the mutant does not change line $line of $file alone"; failed=$((failed + 1)); continue
  fi

  # Run the proof
  # Only a finished run that reports equivalence counts. A time-out or an
  # unproved partition fails the row.
  echo "prove: row $id $file:$line, $script"
  start=$(date +%s)
  cp "$script" "$work/row.eqy"
  (cd "$work" && timeout --kill-after=10 "$limit" eqy -j "$jobs" -d eqy -f row.eqy > eqy.log 2>&1)
  code=$?
  time=$(( $(date +%s) - start ))
  if test $code -eq 0 && grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
    echo "prove: row $id equivalent, $(grep -c 'Proved equivalence of partition' "$work/eqy.log") partitions proved, $time s"
  else
    test $code -eq 124 || test $code -eq 137 && why="timed out after $limit s" || why="exit code $code"
    grep -m 3 -e 'Failed to prove' -e 'ERROR' "$work/eqy.log"
    echo "prove: row $id not proved ($why), see $work/eqy.log"
    failed=$((failed + 1))
  fi
done
test $failed -eq 0
