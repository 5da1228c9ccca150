#!/usr/bin/env bash
# Every unit testbench and every top-level test of the lists under Verilator, in their coverage builds:
# run_tests.sh <top-level list> <unit list> [jobs] [two-bank top-level list]
# Verdicts and run times go to BUILD/verilator/results.txt, the coverage data of each run beside
# its log. Tests named in dv/tb/known_failing.txt are run and reported but do not fail the list.
set -uo pipefail

usage="usage: run_tests.sh <top-level list> <unit list> [jobs] [two-bank top-level list]"
root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:?$usage}
unit_list=${2:?$usage}
jobs=${3:-3}
banks_list=${4:-}
build=${BUILD:-$root/build}
case $build in /*) ;; *) build=$root/$build ;; esac
known=$root/dv/tb/known_failing.txt
results=$build/verilator
cd "$root"
export BUILD=$build

command -v verilator > /dev/null || { echo "FAIL test-verilator: verilator not found"; exit 1; }
tests=$(grep -v -E '^\s*(#|$)' "$list")
units=$(grep -v -E '^\s*(#|$)' "$unit_list")
[ -n "$tests" ] || { echo "FAIL test-verilator: no test in $list"; exit 1; }
[ -n "$units" ] || { echo "FAIL test-verilator: no unit in $unit_list"; exit 1; }
banks_tests=""
if [ -n "$banks_list" ]; then
  banks_tests=$(grep -v -E '^\s*(#|$)' "$banks_list")
  [ -n "$banks_tests" ] || { echo "FAIL test-verilator: no test in $banks_list"; exit 1; }
fi
rm -rf "$results"
mkdir -p "$results"
# The lists of this run, for the coverage scripts to count the verdicts against
printf '%s\n' "$list" "$unit_list" $banks_list > "$results/lists.txt"

# A run of the one-bank list is of kind top, one of the two-bank list of kind banks
run_top() {
  local start=$SECONDS verdict=FAIL kind=top
  [ "${BANKS:-1}" = 2 ] && kind=banks
  bash dv/tb/run_top.sh "$1" "$2" verilator > /dev/null 2>&1 && verdict=PASS
  echo "$verdict $kind $1 $2 $((SECONDS - start))"
}
run_banks() { BANKS=2 run_top "$@"; }
run_unit() {
  local start=$SECONDS verdict=FAIL
  bash dv/cov/run_unit.sh "$1" "$2" > /dev/null 2>&1 && verdict=PASS
  echo "$verdict unit $1 $2 $((SECONDS - start))"
}
export -f run_top run_banks run_unit

# The unit testbenches build and run on one or two jobs from the start, each on one job. The
# top-level models compile on the other jobs, two at least, because each compile job takes one
# group of files. With the two-bank list the two models compile side by side, each on half of
# those jobs, so that neither waits for the other's single-threaded Verilator step.
start=$SECONDS
unit_jobs=$(( jobs >= 6 ? 2 : 1 ))
top_jobs=$(( jobs - unit_jobs > 2 ? jobs - unit_jobs : 2 ))
echo "$units" | xargs -P "$unit_jobs" -L 1 bash -c 'run_unit "$0" "$1"' > "$results/units.txt" &
units_pid=$!

build_model() {
  local banks=$1 compile_jobs=$2 log=$3
  BANKS=$banks VERILATOR_JOBS=$compile_jobs VERILATOR_BUILD_ONLY=1 bash dv/tb/run_top.sh smoke 1 verilator \
    > "$log" 2>&1
}
if [ -n "$banks_list" ]; then
  one_jobs=$(( (top_jobs + 1) / 2 ))
  two_jobs=$(( top_jobs - one_jobs > 1 ? top_jobs - one_jobs : 1 ))
  build_model 1 "$one_jobs" "$results/top_build.log" & one_pid=$!
  build_model 2 "$two_jobs" "$results/top_banks_build.log" & two_pid=$!
  wait $one_pid; one_status=$?
  wait $two_pid; two_status=$?
else
  build_model 1 "$top_jobs" "$results/top_build.log"; one_status=$?
  two_status=0
fi

# Runs of each model whose build passed, the two-bank runs first because the longest runs are
# among them. A failed build fails every run of its list.
: > "$results/top.txt"
: > "$results/runs.txt"
if [ $one_status -eq 0 ]; then
  sed -n 's/^build seconds: /top-level build seconds: /p' "$results/top_build.log"
  echo "$tests" | sed 's/^/run_top /' >> "$results/runs.txt"
else
  cat "$results/top_build.log"
  echo "FAIL test-verilator: top-level build"
  echo "$tests" | while read -r name seed; do echo "FAIL top $name $seed 0"; done >> "$results/top.txt"
fi
if [ -n "$banks_list" ]; then
  if [ $two_status -eq 0 ]; then
    sed -n 's/^build seconds: /two-bank top-level build seconds: /p' "$results/top_banks_build.log"
    { echo "$banks_tests" | sed 's/^/run_banks /'; cat "$results/runs.txt"; } > "$results/runs.tmp"
    mv "$results/runs.tmp" "$results/runs.txt"
  else
    cat "$results/top_banks_build.log"
    echo "FAIL test-verilator: two-bank top-level build"
    echo "$banks_tests" | while read -r name seed; do echo "FAIL banks $name $seed 0"; done >> "$results/top.txt"
  fi
fi
echo "top-level builds done after $((SECONDS - start)) s"

# The runs take every job the unit testbenches leave, and the ones they free when they end
# (GNU xargs runs one more command at a time for each SIGUSR1)
if [ -s "$results/runs.txt" ]; then
  run_jobs=$top_jobs
  kill -0 $units_pid 2> /dev/null || run_jobs=$jobs
  xargs -P "$run_jobs" -L 1 bash -c '"$0" "$1" "$2"' < "$results/runs.txt" >> "$results/top.txt" &
  runs_pid=$!
  if [ "$run_jobs" -lt "$jobs" ]; then
    wait $units_pid
    for _ in $(seq $(( jobs - run_jobs ))); do kill -USR1 $runs_pid 2> /dev/null; done
  fi
  wait $runs_pid
fi
wait $units_pid
cat "$results/units.txt" "$results/top.txt" | sort -k2,2 -k3,3 -k4,4n > "$results/results.txt"
echo "Verilator runs took $((SECONDS - start)) s on $jobs jobs"

# Every listed run must have a verdict
expected=$(( $(echo "$tests" | wc -l) + $(echo "$units" | wc -l) ))
[ -n "$banks_tests" ] && expected=$(( expected + $(echo "$banks_tests" | wc -l) ))
got=$(wc -l < "$results/results.txt")
status=0
if [ "$got" -ne "$expected" ]; then
  echo "FAIL test-verilator: $got verdicts for $expected runs"
  status=1
fi
while read -r verdict kind name seed seconds; do
  printf '%-5s %-5s %-28s %3s %6ss\n' "$verdict" "$kind" "$name" "$seed" "$seconds"
  [ "$verdict" = FAIL ] || continue
  if [ "$kind" != unit ] && [ -f "$known" ] && grep -q -E "^$name( |$)" "$known"; then
    echo "known issue, not counted: $name seed $seed"
  else
    status=1
  fi
done < "$results/results.txt"
[ $status -eq 0 ] && echo "Verilator tests: no unexpected failure" || echo "Verilator tests: FAILED"
exit $status
