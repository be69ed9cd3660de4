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
  function flush() { if (n == 8) { printf "%s\t%s\t%s\t%s\n", f[1], f[2], f[6], f[7] } n = 0 }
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
  file=${place%:*} line=${place##*:}

  # Copy the design twice and mutate the second copy
  # The old text is looked for at its line first, then at its nearest other place.
  work=$out/row-$id
  rm -rf "$work" && mkdir -p "$work/gold" "$work/gate"
  cp -r rtl "$work/gold/" && cp -r rtl "$work/gate/" && cp -r dv/mutants/equiv "$work/"
  found=$(OLD="$old" awk -v n="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { d = (NR > n) ? NR - n : n - NR; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$file")
  if test -z "$found"; then echo "prove: row $id: line gone from $file"; failed=$((failed + 1)); continue; fi
  NEW="$new" awk -v n="$found" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file" > "$work/gate/$file"
  if cmp -s "$work/gold/$file" "$work/gate/$file"; then
    echo "prove: row $id: the mutation left $file unchanged"; failed=$((failed + 1)); continue
  fi

  # Run the proof
  # Only a finished run that reports equivalence counts. A time-out or an
  # unproved partition fails the row.
  echo "prove: row $id $place, $script"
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
