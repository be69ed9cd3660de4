#!/bin/bash
# Formal proof runner

set -u

here=$(cd "$(dirname "$0")" && pwd)

# Run one task and write its result line
if [ "${1:-}" = "--one" ]; then
  out=$2
  limit=$3
  sby_file=$4
  task=$5
  name=$(basename "$sby_file" .sby)
  job=$name${task:+_$task}
  work=$out/$job
  start=$(date +%s)
  (cd "$here" && timeout --kill-after=10 "$limit" sby -f -d "$work" "$sby_file" $task) \
    > "$out/$job.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))

  # Read the verdict
  # Only PASS passes. A time-out or a run without a verdict counts as a failure.
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$out/$job.log" | tail -n 1)
  if [ $code -eq 124 ] || [ $code -eq 137 ]; then
    verdict=TIMEOUT
  elif [ -z "$verdict" ]; then
    verdict=ERROR
  fi

  # Describe the engine and the depth
  config=$work/config.sby
  mode=$(sed -n 's/^mode[[:space:]]*//p' "$config" 2>/dev/null | head -n 1)
  depth=$(sed -n 's/^depth[[:space:]]*//p' "$config" 2>/dev/null | head -n 1)
  engine=$(sed -n '/^\[engines\]/,/^\[/p' "$config" 2>/dev/null | sed -n '2p')
  step=$(sed -n 's/.*failed assertion.* step \([0-9]*\).*/\1/p' "$out/$job.log" | head -n 1)
  case "$mode:$engine" in
    prove:abc\ pdr*) bound="unbounded (PDR)" ;;
    prove:smtbmc*) bound="unbounded (k-induction, k=${depth:-20})" ;;
    cover:*) bound="cover, depth ${depth:-20}" ;;
    bmc:*) bound="bounded, depth ${depth:-20}" ;;
    *) bound="unknown mode" ;;
  esac
  if [ -n "$step" ]; then
    bound="counterexample at step $step"
  fi

  printf '%-8s %-26s %-16s %-34s %5s s\n' "$verdict" "$job" "${engine:-?}" "$bound" "$seconds" \
    > "$out/$job.result"

  # Point at the counterexample or the unreached covers
  if [ "$verdict" != PASS ]; then
    grep -h 'summary: .*\(failed assertion\|trace\|unreached\|  lk_\)' "$out/$job.log" |
      sed -e 's/^SBY [0-9:]* \[[^]]*\] summary: *//' -e 's/^/         /' | head -n 8 \
      >> "$out/$job.result"
  fi
  echo "formal: $verdict $job ($seconds s)"
  exit 0
fi

out=${1:?usage: formal/run.sh OUT_DIR [JOBS] [TIMEOUT_SECONDS]}
jobs=${2:-2}
limit=${3:-300}
long=${FORMAL_LONG:-0}

# Check the tools
missing=""
for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v $tool > /dev/null || missing="$missing $tool"
done
if [ -n "$missing" ]; then
  echo "formal: missing tools:$missing, so this check fails"
  exit 1
fi

rm -rf "$out" && mkdir -p "$out"
out=$(cd "$out" && pwd)

# List every task of every proof
# A task tagged long runs only with FORMAL_LONG=1. Otherwise it is listed as skipped.
list=$out/jobs.txt
skipped=$out/skipped.txt
: > "$list"
: > "$skipped"
for sby_file in "$here"/*.sby; do
  lines=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | sed -e '1d' -e '/^\[/d' -e '/^[[:space:]]*$/d')
  if [ -z "$lines" ]; then
    echo "$(basename "$sby_file") -" >> "$list"
    continue
  fi
  echo "$lines" | while read -r task tags; do
    if [ "$long" != 1 ] && echo " $tags " | grep -q ' long '; then
      echo "$(basename "$sby_file" .sby)_$task" >> "$skipped"
    else
      echo "$(basename "$sby_file") $task" >> "$list"
    fi
  done
done

if [ ! -s "$list" ]; then
  echo "formal: no formal/*.sby, so this check fails"
  exit 1
fi

# Run the tasks, a few at a time
total=$(wc -l < "$list")
echo "formal: $total tasks, $jobs at a time, $limit s each"
start=$(date +%s)
while read -r sby_file task; do
  [ "$task" = "-" ] && task=""
  printf '%s\0%s\0' "$sby_file" "$task"
done < "$list" |
  xargs -0 -n 2 -P "$jobs" "$0" --one "$out" "$limit"
seconds=$(($(date +%s) - start))

# Report every task in list order
echo
printf '%-8s %-26s %-16s %-34s %7s\n' RESULT TASK ENGINE DEPTH TIME
passed=0
while read -r sby_file task; do
  [ "$task" = "-" ] && task=""
  job=$(basename "$sby_file" .sby)${task:+_$task}
  if [ -f "$out/$job.result" ]; then
    cat "$out/$job.result"
    head -n 1 "$out/$job.result" | grep -q '^PASS ' && passed=$((passed + 1))
  else
    echo "ERROR    $job: no result ($out/$job.log)"
  fi
done < "$list"

while read -r job; do
  printf '%-8s %-26s %s\n' SKIP "$job" "long task, not run (FORMAL_LONG=1 runs it)"
done < "$skipped"

failed=$((total - passed))
echo
echo "formal: $passed passed, $failed failed, $(wc -l < "$skipped") long tasks skipped, $seconds s"
test $failed -eq 0
