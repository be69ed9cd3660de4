#!/usr/bin/env bash
# Unit testbench runner
# Builds every unit testbench of dv/unit/list.txt in Verilator and runs its seeds. Each run writes
# one result line (PASS or FAIL) into the result folder given as the first argument.
set -u
out=${1:?result folder}
jobs=${2:-2}
limit=${3:-600}
mkdir -p "$out"

# Build and run one unit testbench
run_unit() {
  local name=$1 top=$2 list=$3 dpi=$4
  shift 4
  local dir=$out/unit-$name
  local src=""
  test "$dpi" = "-" || src=$dpi
  mkdir -p "$dir"
  echo "unit: building $name"
  if ! verilator --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
      -Wno-fatal -Irtl --top-module "$top" -f "$list" $src -LDFLAGS -lz -Mdir "$dir/obj" -o Vtb \
      > "$dir/build.log" 2>&1; then
    for seed in "$@"; do echo "FAIL unit-$name $seed: not built ($dir/build.log)" > "$out/unit-$name.$seed.result"; done
    return
  fi
  for seed in "$@"; do
    local log=$dir/run.$seed.log why=""
    timeout --kill-after=10 "$limit" "$dir/obj/Vtb" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +seed="$seed" > "$log" 2>&1
    local code=$?
    if test $code -eq 124 || test $code -eq 137; then why="timed out after $limit s"
    elif grep -q 'TEST FAILED' "$log"; then why="TEST FAILED"
    elif test $code -ne 0; then why="exit code $code"
    elif ! grep -q 'TEST PASSED' "$log"; then why="no verdict"
    fi
    if test -z "$why"; then echo "PASS unit-$name $seed" > "$out/unit-$name.$seed.result"
    else echo "FAIL unit-$name $seed: $why ($log)" > "$out/unit-$name.$seed.result"; fi
    cat "$out/unit-$name.$seed.result"
  done
}

export -f run_unit
export out limit
grep -v '^#' dv/unit/list.txt | awk 'NF >= 5' | xargs -P "$jobs" -L 1 bash -c 'run_unit "$@"' _
