#!/usr/bin/env bash
# Expression coverage of the units that write pausing changed, over the runs of make test-verilator:
# run_expr.sh [jobs] runs and reports, run_expr.sh report reports the data already there.
# The testbenches are built a second time with --coverage-expr and run into BUILD/coverage_expr.
# Fails on a failed or missing run, a run without data, an unparsed record or a file without
# expression points. The figures are a report and are not judged.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
case $build in /*) ;; *) build=$root/$build ;; esac
out=$build/coverage_expr
results=$out/verilator/results.txt
report=$out/report
files="rtl/lzf_op_arb.sv rtl/lzf_pv_seq.sv rtl/lzf_cur_sched.sv rtl/lzf_line_buf.sv rtl/lzf_axi_rd.sv"
cd "$root"
. dv/cov/run_data.sh

command -v verilator_coverage > /dev/null || { echo "FAIL coverage-expr: verilator_coverage not found"; exit 1; }

status=0
if [ "${1:-}" != report ]; then
  jobs=${1:-3}
  mkdir -p "$out"
  # Every other design file is left out of the build's coverage: with all of it counted, the
  # top-level model did not compile within two hours
  { echo '`verilator_config'
    for source in rtl/*.sv; do
      case " $files " in *" $source "*) ;; *) echo "coverage_off -file \"*$source\"" ;; esac
    done; } > "$out/expr_only.vlt"
  # The error-rate test judges its counts with the Python of the main build folder
  BUILD=$out VERILATOR_FLAGS="--coverage-expr $out/expr_only.vlt" CHECK_PYTHON=${CHECK_PYTHON:-$build/venv/bin/python} \
    bash dv/cov/run_tests.sh dv/tb/top_tests.txt dv/cov/units.txt "$jobs" > "$out/run.log" 2>&1 || status=1
  grep -E '^(FAIL|known issue|Verilator|top-level build)' "$out/run.log"
fi

[ -s "$results" ] || { echo "FAIL coverage-expr: no results in $results"; exit 1; }
rm -rf "$report"
mkdir -p "$report"

# Every run of the lists must have passed and left its data
gather_run_data "$out" "$results" coverage-expr || status=1
[ ${#data[@]} -gt 0 ] || { echo "FAIL coverage-expr: no data"; exit 1; }

# Expression points only, merged and annotated
verilator_coverage --filter-type expr --write "$report/expr.dat" "${data[@]}" > "$report/merge.log" 2>&1 \
  || { cat "$report/merge.log"; echo "FAIL coverage-expr: merge"; exit 1; }
verilator_coverage --annotate "$report/annotated" --annotate-min 1 --annotate-all --annotate-points \
  "$report/expr.dat" > "$report/annotate.log" 2>&1 \
  || { cat "$report/annotate.log"; echo "FAIL coverage-expr: annotation"; exit 1; }

python3 dv/cov/expr_summary.py "$report/expr.dat" --files $files --rst "$report/summary.rst" \
  > "$report/summary.txt" 2>&1 || status=1
sed -n '/^points not hit/q;p' "$report/summary.txt"

echo
echo "annotated sources in $report/annotated, points not hit in $report/summary.txt"
[ $status -eq 0 ] && echo "coverage-expr: PASS" || echo "coverage-expr: FAILED"
exit $status
