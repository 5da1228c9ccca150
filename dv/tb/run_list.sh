#!/usr/bin/env bash
# Run every top-level test of a list (lines: test seed [banks]), a few at a time.
# A third field sets BANKS for that test alone, else BANKS of the environment holds.
# Tests named in dv/tb/known_failing.txt are run and reported but do not fail the list.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:?usage: run_list.sh <list> [jobs]}
jobs=${2:-4}
known=$root/dv/tb/known_failing.txt
build=${BUILD:-$root/build}
case $build in /*) ;; *) build=$root/$build ;; esac
top_dir=$build/top
[ "${BANKS:-1}" = 2 ] && top_dir=$build/top_banks
mkdir -p "$top_dir"
results=$top_dir/results.txt

grep -v -E '^\s*(#|$)' "$list" \
  | xargs -P "$jobs" -L 1 bash -c 'if BANKS=${2:-${BANKS:-1}} bash "'"$root"'/dv/tb/run_top.sh" "$0" "$1" > /dev/null 2>&1; then echo "PASS $0 $1${2:+ banks $2}"; else echo "FAIL $0 $1${2:+ banks $2}"; fi' \
  | sort > "$results"
cat "$results"

status=0
while read -r verdict name seed extra; do
  [ "$verdict" = FAIL ] || continue
  if [ -f "$known" ] && grep -q -E "^$name( |$)" "$known"; then
    echo "known issue, not counted: $name seed $seed"
  else
    status=1
  fi
done < "$results"
[ $status -eq 0 ] && echo "top-level tests: no unexpected failure" || echo "top-level tests: FAILED"
exit $status
