#!/usr/bin/env bash
# Coverage of the Verilator runs of make test-verilator: merged, annotated and judged.
# Fails on a failed or missing run, a run without data, an unparsed record, a file of the design
# missing from the data, a file or the total under 90 percent of its line or branch
# points, and a covergroup bin missed that dv/cov/cover_waivers.txt does not list.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
case $build in /*) ;; *) build=$root/$build ;; esac
min=90
results=$build/verilator/results.txt
cov=$build/coverage
cd "$root"
. dv/cov/run_data.sh

command -v verilator_coverage > /dev/null || { echo "FAIL coverage: verilator_coverage not found"; exit 1; }
[ -s "$results" ] || { echo "FAIL coverage: no results of make test-verilator in $results"; exit 1; }
rm -rf "$cov"
mkdir -p "$cov"

# Every run of the lists must have passed and left its data
status=0
gather_run_data "$build" "$results" coverage || status=1
[ ${#data[@]} -gt 0 ] || { echo "FAIL coverage: no data"; exit 1; }

verilator_coverage --write "$cov/merged.dat" "${data[@]}" > "$cov/merge.log" 2>&1 \
  || { cat "$cov/merge.log"; echo "FAIL coverage: merge"; exit 1; }
verilator_coverage --annotate "$cov/annotated" --annotate-min 1 --annotate-all --annotate-points \
  "$cov/merged.dat" > "$cov/annotate.log" 2>&1 \
  || { cat "$cov/annotate.log"; echo "FAIL coverage: annotation"; exit 1; }

# Line and branch points of the design
python3 dv/cov/cov_summary.py "$cov/merged.dat" --files rtl/lzf_pcmc.f --no-points dv/cov/no_points.txt \
  --exclude dv/cov/exclusions.txt --min "$min" --holes --rst "$cov/summary.rst" > "$cov/summary.txt" 2>&1 || status=1
sed -n '/^cover properties/q;/^points not hit/q;p' "$cov/summary.txt"
grep "^FAIL" "$cov/summary.txt"

# Bins of the cover points
python3 dv/cov/cover_report.py "$cov/merged.dat" --waivers dv/cov/cover_waivers.txt \
  --groups job_cg retire_cg gap_cg half_cg ladder_cg wake_cg flip_cg lend_cg count_cg own_cg \
  free_cg job_bank_cg park_grant_cg park_cg --rst "$cov/cover_points.rst" > "$cov/cover_points.txt" 2>&1 || status=1
echo
cat "$cov/cover_points.txt"

echo
echo "annotated sources in $cov/annotated, points not hit in $cov/summary.txt"
[ $status -eq 0 ] && echo "coverage: PASS" || echo "coverage: FAILED"
exit $status
