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

# Share the cores among the builds that run at once
# UNIT_BUILD_JOBS, when set, gives the compile jobs of each build instead.
cores=$(nproc)
build_jobs=${UNIT_BUILD_JOBS:-$(( (cores + jobs - 1) / jobs ))}

# Build one unit testbench
# The C++ of the model is compiled file by file at -O1. The default -Os takes
# minutes on each of the large sequential functions of the gearbox slices,
# where -O1 takes seconds, and the tests ran no slower.
# The rx testbench, at both sizes, is compiled at -O0 instead. Its initial block becomes one
# function of about 92,000 lines, and its build took about 540 s of processor
# time at -O1 against about 190 s at -O0. Each of its seeds then runs for
# about 30 s instead of 3 s, which costs less than the build saves.
build_unit() {
  local name=$1 top=$2 files=$3 dpi=$4
  local dir=$out/unit-$name src="" level=-O1
  test "$dpi" = "-" || src=$dpi
  case $name in rx | rx2) level=-O0 ;; esac
  rm -rf "$dir" && mkdir -p "$dir"
  echo "unit: building $name at $level"
  verilator --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
    --build-jobs "$build_jobs" --output-groups 0 -MAKEFLAGS OPT_FAST=$level \
    -Wno-fatal -Irtl ${UNIT_VL_FLAGS:-} --top-module "$top" -f "$files" $src -LDFLAGS -lz -Mdir "$dir/obj" -o Vtb \
    > "$dir/build.log" 2>&1 || echo "unit: $name did not build, see $dir/build.log"
}

# Run one seed of a unit testbench
# A unit that did not build has no Vtb, and each of its seeds fails as not built.
run_seed() {
  local name=$1 seed=$2
  local dir=$out/unit-$name cover=""
  test -z "${UNIT_COVERAGE_DIR:-}" || cover=+verilator+coverage+file+$UNIT_COVERAGE_DIR/unit-$name.$seed.dat
  dv/verdict.sh "$out/unit-$name.$seed.result" "unit-$name $seed" "$limit" "$dir/obj/Vtb" "$dir/run.$seed.log" \
    "$dir/obj/Vtb" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" $cover
}

# Build every selected unit, then run every seed
# The seeds of one unit run side by side, so its longest seed, not the sum of
# its seeds, sets the time of the step.
export -f build_unit run_seed
export out limit build_jobs
awk '{print $1, $2, $3, $4}' <<< "$rows" | xargs -P "$jobs" -L 1 bash -c 'build_unit "$@" || true' _
awk -v seed="${SEED:-}" '{ if (seed != "") print $1, seed; else for (i = 5; i <= NF; i++) print $1, $i }' <<< "$rows" |
  xargs -P "$jobs" -L 1 bash -c 'run_seed "$@" || true' _
