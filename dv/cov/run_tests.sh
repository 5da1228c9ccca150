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
one_jobs=$top_jobs
two_jobs=0
if [ -n "$banks_list" ]; then
  one_jobs=$(( (top_jobs + 1) / 2 ))
  two_jobs=$(( top_jobs - one_jobs > 1 ? top_jobs - one_jobs : 1 ))
fi
echo "$units" | xargs -P "$unit_jobs" -L 1 bash -c 'run_unit "$0" "$1"' > "$results/units.txt" &
units_pid=$!

build_model() {
  BANKS=$1 VERILATOR_JOBS=$2 VERILATOR_BUILD_ONLY=1 bash dv/tb/run_top.sh smoke 1 verilator > "$3" 2>&1
}
build_model 1 "$one_jobs" "$results/top_build.log" &
one_pid=$!
two_pid=""
if [ -n "$banks_list" ]; then
  build_model 2 "$two_jobs" "$results/top_banks_build.log" &
  two_pid=$!
fi

# The top-level runs of a model are queued as soon as its build is done, and a pool runs them as
# the builds and the unit testbenches give their jobs back (GNU xargs runs one more command at a
# time for each SIGUSR1). Queued lines are short, so each one is written whole.
: > "$results/top.txt"
rm -f "$results/runs.fifo"
mkfifo "$results/runs.fifo"
xargs -P 1 -L 1 bash -c '"$0" "$1" "$2"' < "$results/runs.fifo" >> "$results/top.txt" &
pool_pid=$!
exec 8> "$results/runs.fifo"
pool_jobs=0
give_jobs() {
  local n
  for ((n = 0; n < $1 && pool_jobs < jobs; n++)); do
    if [ $pool_jobs -gt 0 ]; then kill -USR1 $pool_pid 2> /dev/null; fi
    pool_jobs=$((pool_jobs + 1))
  done
}
queue_runs() {
  local kind=$1 status=$2 log=$3 label=$4 runs=$5 name seed
  if [ "$status" -eq 0 ]; then
    sed -n "s/^build seconds: /$label build seconds: /p" "$log"
    echo "$label build done after $((SECONDS - start)) s"
    echo "$runs" | while read -r name seed; do echo "run_$kind $name $seed" >&8; done
  else
    cat "$log"
    echo "FAIL test-verilator: $label build"
    echo "$runs" | while read -r name seed; do echo "FAIL $kind $name $seed 0"; done >> "$results/top.txt"
  fi
}

pending=($units_pid $one_pid $two_pid)
while [ ${#pending[@]} -gt 0 ]; do
  wait -n -p finished "${pending[@]}"
  status=$?
  case $finished in
    "$units_pid") give_jobs "$unit_jobs" ;;
    "$one_pid") queue_runs top "$status" "$results/top_build.log" "top-level" "$tests"
      give_jobs "$one_jobs" ;;
    "$two_pid") queue_runs banks "$status" "$results/top_banks_build.log" "two-bank top-level" "$banks_tests"
      give_jobs "$two_jobs" ;;
  esac
  pending=($(for p in "${pending[@]}"; do [ "$p" = "$finished" ] || echo "$p"; done))
done
exec 8>&-
wait $pool_pid
rm -f "$results/runs.fifo"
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
