#!/usr/bin/env bash
# Unit testbench runner
set -u

# Read the arguments
# SEED, when set, replaces the seeds of the list, and no unit name means every unit.
# UNIT_VL_FLAGS adds build options, and with UNIT_COVERAGE_DIR set every run
# writes its coverage data there.
if test $# -lt 3; then
  echo "usage: dv/unit/run.sh RESULTS JOBS LIMIT [NAME..]" >&2
  exit 2
fi
out=$1 jobs=$2 limit=$3
shift 3
list=dv/unit/list.txt
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Select the rows
rows=$(grep -v '^#' "$list" | awk 'NF >= 5')
for name in "$@"; do
  grep -q "^$name " <<< "$rows" || { echo "FAIL unit-$name: not in $list" | tee "$out/unit-$name.none.result"; }
done
if test $# -gt 0; then
  rows=$(awk 'NR == FNR { keep[$1] = 1; next } $1 in keep' <(printf '%s\n' "$@") - <<< "$rows")
fi
test -n "$rows" || exit 0

# Build and run one unit testbench
run_unit() {
  local name=$1 top=$2 files=$3 dpi=$4
  shift 4
  local dir=$out/unit-$name src="" cover=""
  test "$dpi" = "-" || src=$dpi
  if test -n "${SEED:-}"; then set -- "$SEED"; fi
  rm -rf "$dir" && mkdir -p "$dir"
  echo "unit: building $name"
  verilator --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique -j 0 \
    -Wno-fatal -Irtl ${UNIT_VL_FLAGS:-} --top-module "$top" -f "$files" $src -LDFLAGS -lz -Mdir "$dir/obj" -o Vtb \
    > "$dir/build.log" 2>&1 || echo "unit: $name did not build, see $dir/build.log"
  for seed in "$@"; do
    test -z "${UNIT_COVERAGE_DIR:-}" || cover=+verilator+coverage+file+$UNIT_COVERAGE_DIR/unit-$name.$seed.dat
    dv/verdict.sh "$out/unit-$name.$seed.result" "unit-$name $seed" "$limit" "$dir/obj/Vtb" "$dir/run.$seed.log" \
      "$dir/obj/Vtb" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" $cover
  done
}

export -f run_unit
export out limit
xargs -P "$jobs" -L 1 bash -c 'run_unit "$@" || true' _ <<< "$rows"
