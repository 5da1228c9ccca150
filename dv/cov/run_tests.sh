#!/usr/bin/env bash
# Every unit testbench and every top-level test of a list under Verilator, in its coverage build:
# run_tests.sh <top-level list> <unit list> [jobs]
# Verdicts and run times go to BUILD/verilator/results.txt, the coverage data of each run beside
# its log. Tests named in dv/tb/known_failing.txt are run and reported but do not fail the list.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:?usage: run_tests.sh <top-level list> <unit list> [jobs]}
unit_list=${2:?usage: run_tests.sh <top-level list> <unit list> [jobs]}
jobs=${3:-3}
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
rm -rf "$results"
mkdir -p "$results"

run_top() {
  local start=$SECONDS verdict=FAIL
  bash dv/tb/run_top.sh "$1" "$2" verilator > /dev/null 2>&1 && verdict=PASS
  echo "$verdict top $1 $2 $((SECONDS - start))"
}
run_unit() {
  local start=$SECONDS verdict=FAIL
  bash dv/cov/run_unit.sh "$1" "$2" > /dev/null 2>&1 && verdict=PASS
  echo "$verdict unit $1 $2 $((SECONDS - start))"
}
export -f run_top run_unit

# The top-level model compiles on most of the jobs, and on two at least, because each compile job
# takes one group of its files, while the unit testbenches build and run beside it, one or two at a
# time, each on one job
start=$SECONDS
unit_jobs=$(( jobs >= 6 ? 2 : 1 ))
top_jobs=$(( jobs - unit_jobs > 2 ? jobs - unit_jobs : 2 ))
echo "$units" | xargs -P "$unit_jobs" -L 1 bash -c 'run_unit "$0" "$1"' > "$results/units.txt" &
units_pid=$!
if VERILATOR_JOBS=$top_jobs VERILATOR_BUILD_ONLY=1 bash dv/tb/run_top.sh smoke 1 verilator \
  > "$results/top_build.log" 2>&1; then
  sed -n 's/^build seconds: /top-level build seconds: /p' "$results/top_build.log"
  echo "$tests" | xargs -P "$top_jobs" -L 1 bash -c 'run_top "$0" "$1"' > "$results/top.txt"
else
  cat "$results/top_build.log"
  echo "FAIL test-verilator: top-level build"
  echo "$tests" | while read -r name seed; do echo "FAIL top $name $seed 0"; done > "$results/top.txt"
fi
wait $units_pid
cat "$results/units.txt" "$results/top.txt" | sort -k2,2 -k3,3 -k4,4n > "$results/results.txt"
echo "Verilator runs took $((SECONDS - start)) s on $jobs jobs"

# Every listed run must have a verdict
expected=$(( $(echo "$tests" | wc -l) + $(echo "$units" | wc -l) ))
got=$(wc -l < "$results/results.txt")
status=0
if [ "$got" -ne "$expected" ]; then
  echo "FAIL test-verilator: $got verdicts for $expected runs"
  status=1
fi
while read -r verdict kind name seed seconds; do
  printf '%-5s %-5s %-28s %3s %6ss\n' "$verdict" "$kind" "$name" "$seed" "$seconds"
  [ "$verdict" = FAIL ] || continue
  if [ "$kind" = top ] && [ -f "$known" ] && grep -q -E "^$name( |$)" "$known"; then
    echo "known issue, not counted: $name seed $seed"
  else
    status=1
  fi
done < "$results/results.txt"
[ $status -eq 0 ] && echo "Verilator tests: no unexpected failure" || echo "Verilator tests: FAILED"
exit $status
