#!/usr/bin/env bash
# Line and branch coverage of the design: run.sh <top-level list> <unit list> [jobs]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:?usage: run.sh <top-level list> <unit list> [jobs]}
unit_list=${2:?usage: run.sh <top-level list> <unit list> [jobs]}
jobs=${3:-2}
build=${BUILD:-$root/build}
case $build in /*) ;; *) build=$root/$build ;; esac
cov=$build/coverage
runs=$build/top/coverage
cd "$root"

command -v verilator_coverage > /dev/null || { echo "FAIL coverage: verilator_coverage not found"; exit 1; }
tests=$(grep -v -E '^\s*(#|$)' "$list")
[ -n "$tests" ] || { echo "FAIL coverage: no test in $list"; exit 1; }
units=$(grep -v -E '^\s*(#|$)' "$unit_list")

# Data of earlier runs must not leak into the merge
rm -rf "$cov" "$runs" "$build/unit_coverage"
mkdir -p "$cov"

run_one() {
  local name=$1 seed=$2 start=$SECONDS
  if COVERAGE=1 BUILD="$build" bash dv/tb/run_top.sh "$name" "$seed" verilator > /dev/null 2>&1; then
    echo "PASS $name $seed $((SECONDS - start))s"
  else
    echo "FAIL $name $seed $((SECONDS - start))s"
  fi
}

# A unit testbench gets its own coverage build, on the options of the top level. Two units
# build at once, so each compiles on one job.
run_unit() {
  local name=$1 seed=$2 start=$SECONDS
  shift 2
  local out=$build/unit_coverage/$name
  rm -rf "$out"
  mkdir -p "$out"
  if verilator --binary --timing --assert -j 1 -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
    --coverage-line --coverage-user dv/cov/coverage.vlt --top-module "tb_$name" -Mdir "$out/obj" \
    -CFLAGS "-O1 -I$PWD/dv/model" -f "dv/tb/$name.f" "$@" > "$out/build.log" 2>&1 \
    && (cd "$out" && ./obj/Vtb_$name +seed="$seed" +verilator+seed+"$seed" \
      +verilator+coverage+file+"$out/coverage.dat" > run.log 2>&1) \
    && grep -q "^PASS" "$out/run.log"; then
    echo "PASS unit $name $seed $((SECONDS - start))s"
  else
    echo "FAIL unit $name $seed $((SECONDS - start))s"
  fi
}
export -f run_one run_unit
export build

# The first test builds the model alone, the others share it
start=$SECONDS
first=$(echo "$tests" | head -n 1)
run_one $first > "$cov/results.txt"
echo "$tests" | tail -n +2 | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' >> "$cov/results.txt"
sort -k2 -o "$cov/results.txt" "$cov/results.txt"
cat "$cov/results.txt"
echo "top-level runs took $((SECONDS - start)) s on $jobs jobs"
set -- $first
grep -h "^build seconds" "$runs/$1.$2/build.log" 2> /dev/null | sed 's/^/top-level model /'

start=$SECONDS
if [ -n "$units" ]; then
  echo "$units" | xargs -r -P "$jobs" -L 1 bash -c 'run_unit "$@"' run_unit | sort > "$cov/unit_results.txt"
fi
touch "$cov/unit_results.txt"
cat "$cov/unit_results.txt"
echo "unit builds and runs took $((SECONDS - start)) s on $jobs jobs"

status=0
grep -q "^FAIL" "$cov/results.txt" "$cov/unit_results.txt" && { echo "FAIL coverage: a test failed"; status=1; }

# Every passing run must have left its data
data=()
while read -r verdict name seed _; do
  [ "$verdict" = PASS ] || continue
  file=$runs/$name.$seed/coverage.dat
  if [ -s "$file" ]; then
    data+=("$file")
  else
    echo "FAIL coverage: no data from $name seed $seed"
    status=1
  fi
done < "$cov/results.txt"
unit_data=()
while read -r verdict _ name seed _; do
  [ "$verdict" = PASS ] || continue
  file=$build/unit_coverage/$name/coverage.dat
  if [ -s "$file" ]; then
    unit_data+=("$file")
  else
    echo "FAIL coverage: no data from unit $name"
    status=1
  fi
done < "$cov/unit_results.txt"
[ ${#data[@]} -gt 0 ] || { echo "FAIL coverage: no data"; exit 1; }

# Merge, annotate and summarize: the top level alone, then with the unit testbenches
verilator_coverage --write "$cov/top.dat" "${data[@]}" > "$cov/merge.log" 2>&1 \
  && verilator_coverage --write "$cov/merged.dat" "${data[@]}" "${unit_data[@]}" >> "$cov/merge.log" 2>&1 \
  || { cat "$cov/merge.log"; echo "FAIL coverage: merge"; exit 1; }
for set in top merged; do
  verilator_coverage --report summary "$cov/$set.dat" > "$cov/report_$set.txt" 2>&1 \
    || { cat "$cov/report_$set.txt"; echo "FAIL coverage: report"; exit 1; }
done
python3 dv/cov/cov_summary.py "$cov/top.dat" --holes > "$cov/summary_top.txt" \
  || { echo "FAIL coverage: summary"; exit 1; }
echo "top-level tests"
sed -n '/^points not hit/q;p' "$cov/summary_top.txt"
echo "top-level and unit tests"
verilator_coverage --annotate "$cov/annotated" --annotate-min 1 --annotate-all --annotate-points "$cov/merged.dat" \
  > "$cov/annotate.log" 2>&1 || { cat "$cov/annotate.log"; echo "FAIL coverage: annotation"; exit 1; }
python3 dv/cov/cov_summary.py "$cov/merged.dat" --holes > "$cov/summary.txt" \
  || { echo "FAIL coverage: summary"; exit 1; }
sed -n '/^points not hit/q;p' "$cov/summary.txt"
echo "annotated sources in $cov/annotated, points not hit in $cov/summary.txt and $cov/summary_top.txt"
exit $status
