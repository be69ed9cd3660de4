#!/usr/bin/env bash
# Coverage run
set -u

# Read the arguments
# --build-only stops after the build of the top-level testbench. --built skips
# that build and takes the testbench of an earlier --build-only run, which must
# have passed and must be newer than every file of rtl/ and dv/. MODULES picks
# the build size, with its own testbench, test list, known failures and unit
# testbench rows (file lists ending in _m2.f for two modules).
phase=all
case ${1:-} in
  --build-only) phase=build; shift ;;
  --built) phase=run; shift ;;
esac
if test $# -lt 5; then
  echo "usage: dv/coverage/run.sh [--build-only | --built] MODULES OUT JOBS LIMIT MINIMUM" >&2
  exit 2
fi
modules=$1 out=$2 jobs=$3 limit=$4 minimum=$5
case $modules in
  1) tag="" ;;
  2) tag=_m2 ;;
  *) echo "coverage: MODULES must be 1 or 2, not '$modules'"; exit 2 ;;
esac
tb_list=dv/tb$tag.f
tb_top=tb_top
test_list=dv/tests/list$tag.txt
known_list=dv/tests/known_failures$tag.txt
unit_list=dv/unit/list.txt
exclusions=dv/coverage/exclusions.txt
plan=dv/testplan.rst
config=dv/coverage/coverage.vlt
test -d rtl && test -f Makefile || { echo "coverage: run from the repository root"; exit 1; }

# Check the tools and inputs
for tool in verilator verilator_coverage gawk timeout xargs; do
  command -v $tool > /dev/null || { echo "coverage: $tool not found"; exit 1; }
done
for file in $tb_list dv/dpi.list $test_list $known_list $unit_list $exclusions $plan $config; do
  test -f $file || { echo "coverage: $file missing"; exit 1; }
done
start=$(date +%s)
cover="--coverage-line --coverage-user $config"

# Build the top-level testbench with coverage
# The C++ is compiled file by file at -O1, as dv/unit/run.sh explains. The
# marker file built is written only when the build passes.
if test $phase != run; then
  rm -rf "$out" && mkdir -p "$out"
  out=$(cd "$out" && pwd)
  flags="--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal"
  flags="$flags --build-jobs $jobs --output-groups 0 -MAKEFLAGS OPT_FAST=-O1"
  dpi=$(sed -e 's/#.*//' dv/dpi.list)
  echo "coverage: building the top-level testbench with MODULES=$modules, log in $out/build.log"
  if ! verilator $flags $cover --top-module $tb_top -f $tb_list $dpi -LDFLAGS -lz -Mdir "$out/obj" -o Vtb \
    > "$out/build.log" 2>&1; then
    tail -n 40 "$out/build.log"
    echo "coverage: the testbench did not build"
    exit 1
  fi
  touch "$out/built"
  echo "coverage: build done after $(( $(date +%s) - start )) s"
  test $phase != build || exit 0
fi

# Check the testbench of an earlier build
if test $phase = run; then
  if ! test -f "$out/built"; then
    test -f "$out/build.log" && tail -n 40 "$out/build.log"
    echo "coverage: no testbench built by dv/coverage/run.sh --build-only in $out"
    exit 1
  fi
  newer=$(find rtl dv -type f -newer "$out/built" | head -n 1)
  if test -n "$newer"; then
    echo "coverage: $newer changed after the testbench was built, so the build cannot be used"
    exit 1
  fi
  out=$(cd "$out" && pwd)
  echo "coverage: taking the testbench built in $out"
fi
rm -rf "$out/runs" "$out/data" "$out/failed" "$out/annotate" "$out"/merged.* "$out/gaps.txt"
mkdir -p "$out/runs" "$out/data" "$out/failed"

# Run every row of the test list
rows=$(awk '$1 !~ /^#/ && NF >= 2 {print $1, $2}' $test_list)
test -n "$rows" || { echo "coverage: no row in $test_list"; exit 1; }
echo "coverage: running $(wc -l <<< "$rows") tests of $test_list, $jobs at a time"
run_row() {
  local name=$1 seed=$2
  dv/verdict.sh "$out/runs/$name.$seed.result" "$name $seed" "$limit" "$out/obj/Vtb" "$out/runs/$name.$seed.log" \
    "$out/obj/Vtb" +verilator+seed+"$seed" +verilator+rand+reset+2 +test="$name" +seed="$seed" \
    +verilator+coverage+file+"$out/data/$name.$seed.dat"
}
export -f run_row
export out limit
xargs -P "$jobs" -L 1 bash -c 'run_row "$@" || true' _ <<< "$rows"

# Run the unit testbenches of this size with coverage
# A row whose file list ends in _m2.f builds its testbench with two modules.
if test "$modules" = 2; then
  unit_rows=$(grep -v '^#' $unit_list | awk 'NF >= 5 && $3 ~ /_m2\.f$/')
else
  unit_rows=$(grep -v '^#' $unit_list | awk 'NF >= 5 && $3 !~ /_m2\.f$/')
fi
test -n "$unit_rows" || { echo "coverage: no unit testbench row of MODULES=$modules in $unit_list"; exit 1; }
units=$(awk '{runs += NF - 4} END {print runs + 0}' <<< "$unit_rows")
echo "coverage: unit testbenches of MODULES=$modules in $unit_list, $units runs"
UNIT_VL_FLAGS="$cover" UNIT_COVERAGE_DIR="$out/data" dv/unit/run.sh "$out/runs" "$jobs" "$limit" \
  $(awk '{print $1}' <<< "$unit_rows")

# Judge the runs
# Only passing runs add coverage. The data of a failing run is moved aside.
expected=$(( $(wc -l <<< "$rows") + units ))
results=$(ls "$out/runs" | grep -c '\.result$')
passed=$(cat "$out"/runs/*.result /dev/null | grep -c '^PASS')
failed=0 known=0
if test "$results" -ne "$expected"; then
  echo "coverage: $results results for $expected runs"
  failed=$(( expected > results ? expected - results : 1 ))
fi
for row in $(cat "$out"/runs/*.result /dev/null | awk '$1 == "FAIL" {sub(":", "", $2); sub(":", "", $3); print $2 "." $3}'); do
  test -f "$out/data/$row.dat" && mv "$out/data/$row.dat" "$out/failed/"
  # Take unit testbench failures from the one-module list, as make test does
  list=$known_list
  case $row in unit-*) list=dv/tests/known_failures.txt ;; esac
  if awk '$1 !~ /^#/ {print $1 "." $2}' $list | grep -qx "$row"; then
    echo "known failure: $row (listed in $list), its data is not merged"
    known=$((known + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "coverage: $passed passed, $failed failed, $known known failures"

# Merge the data of the passing runs
data=$(ls "$out"/data/*.dat 2> /dev/null | wc -l)
if test "$data" -ne "$passed"; then
  echo "coverage: $data data files for $passed passing runs"
  failed=$((failed + 1))
fi
test "$data" -gt 0 || { echo "coverage: no coverage data"; exit 1; }
echo "coverage: merging $data data files"
verilator_coverage --write "$out/merged.dat" "$out"/data/*.dat || { echo "coverage: merge failed"; exit 1; }
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || { echo "coverage: lcov export failed"; exit 1; }
verilator_coverage --annotate "$out/annotate" --annotate-all --annotate-points "$out/merged.dat" > /dev/null ||
  { echo "coverage: annotation failed"; exit 1; }

# Report and judge the figures
gawk -v modules="$modules" -v minimum="$minimum" -v gaps="$out/gaps.txt" -v info="$out/merged.info" \
  -f dv/coverage/report.awk $exclusions $plan "$out/merged.dat"
figures=$?
echo "coverage: uncovered lines and branches in $out/gaps.txt, annotated sources in $out/annotate"
echo "coverage: wall time $(( $(date +%s) - start )) s on $jobs jobs"
test $figures -eq 0 && test $failed -eq 0
