#!/usr/bin/env bash
# Coverage run
set -u

# Read the arguments
if test $# -lt 4; then
  echo "usage: dv/coverage/run.sh OUT JOBS LIMIT MINIMUM" >&2
  exit 2
fi
out=$1 jobs=$2 limit=$3 minimum=$4
tb_list=dv/tb.f
tb_top=tb_top
test_list=dv/tests/list.txt
known_list=dv/tests/known_failures.txt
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
rm -rf "$out" && mkdir -p "$out/runs" "$out/data" "$out/failed"
out=$(cd "$out" && pwd)

# Build the top-level testbench with coverage
flags="--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -j $jobs"
cover="--coverage-line --coverage-user $config"
# Build each unit testbench on one core, because JOBS of them build at once
unit_flags="$cover -j 1"
dpi=$(sed -e 's/#.*//' dv/dpi.list)
echo "coverage: building the top-level testbench, log in $out/build.log"
if ! verilator $flags $cover --top-module $tb_top -f $tb_list $dpi -LDFLAGS -lz -Mdir "$out/obj" -o Vtb \
  > "$out/build.log" 2>&1; then
  tail -n 40 "$out/build.log"
  echo "coverage: the testbench did not build"
  exit 1
fi
echo "coverage: build done after $(( $(date +%s) - start )) s"

# Run every row of the test list
rows=$(awk '$1 !~ /^#/ && NF >= 2 {print $1, $2}' $test_list)
test -n "$rows" || { echo "coverage: no row in $test_list"; exit 1; }
echo "coverage: running $(wc -l <<< "$rows") tests, $jobs at a time"
run_row() {
  local name=$1 seed=$2
  dv/verdict.sh "$out/runs/$name.$seed.result" "$name $seed" "$limit" "$out/obj/Vtb" "$out/runs/$name.$seed.log" \
    "$out/obj/Vtb" +verilator+seed+"$seed" +verilator+rand+reset+2 +test="$name" +seed="$seed" \
    +verilator+coverage+file+"$out/data/$name.$seed.dat"
}
export -f run_row
export out limit
xargs -P "$jobs" -L 1 bash -c 'run_row "$@" || true' _ <<< "$rows"

# Run the unit testbenches with coverage
units=$(grep -v '^#' $unit_list | awk 'NF >= 5 {runs += NF - 4} END {print runs + 0}')
echo "coverage: unit testbenches of $unit_list, $units runs"
UNIT_VL_FLAGS="$unit_flags" UNIT_COVERAGE_DIR="$out/data" dv/unit/run.sh "$out/runs" "$jobs" "$limit"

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
  if awk '$1 !~ /^#/ {print $1 "." $2}' $known_list | grep -qx "$row"; then
    echo "known failure: $row (listed in $known_list), its data is not merged"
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
gawk -v minimum="$minimum" -v gaps="$out/gaps.txt" -v info="$out/merged.info" \
  -f dv/coverage/report.awk $exclusions $plan "$out/merged.dat"
figures=$?
echo "coverage: uncovered lines and branches in $out/gaps.txt, annotated sources in $out/annotate"
echo "coverage: wall time $(( $(date +%s) - start )) s on $jobs jobs"
test $figures -eq 0 && test $failed -eq 0
