#!/usr/bin/env bash
# Apply each mutant of the enabled units to a copy of the tree and run its test.
# usage: run.sh <build folder> [jobs]
# A mutant is killed when its test reports FAIL or an assertion error in simulation. A build error or
# a wall-clock time-out is not a kill.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:?usage: run.sh <build folder> [jobs]}
jobs=${2:-4}
case $build in /*) ;; *) build=$root/$build ;; esac
mkdir -p "$build"
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/ci_units.txt
timeout_s=${MUTANT_TIMEOUT:-120}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 target=$7
  local copy=$build/m$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar -cf - --exclude=./build --exclude=./.git .) | tar -xf - -C "$copy"

  # The line is found by its text; the recorded number picks among equal lines
  local hits n best=""
  hits=$(awk -v old="$old" '{ t = $0; sub(/^[ \t]+/, "", t); if (t == old) print NR }' "$copy/$file")
  if [ -z "$hits" ]; then
    echo "$id $unit GONE"
    return
  fi
  for n in $hits; do
    if [ -z "$best" ] || [ $(( (n - line) * (n - line) )) -lt $(( (best - line) * (best - line) )) ]; then
      best=$n
    fi
  done
  OLD="$old" NEW="$new" LINE=$best perl -i -pe 'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' "$copy/$file"

  local log=$copy/mutant.log
  timeout "$timeout_s" make -C "$copy" "$target" BUILD="$copy/build" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "$id $unit TIMEOUT (not a kill)"
  elif grep -q -E "^FAIL|${SIM_FAIL_PATTERN:-^FAIL}" "$copy/build"/unit/*/run.log 2>/dev/null; then
    echo "$id $unit KILLED"
  elif [ $rc -ne 0 ]; then
    echo "$id $unit BUILD-ERROR (not a kill)"
  else
    echo "$id $unit SURVIVED"
  fi
}
export -f run_one
export build root timeout_s SIM_FAIL_PATTERN

grep -P '^[0-9]+\t' "$table" | while IFS=$'\t' read -r id unit class file line old new target; do
  grep -qx "$unit" "$enabled" || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$target"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ | sort -n | tee "$build/results.txt"

if grep -q -v -E ' KILLED$' "$build/results.txt"; then
  echo "mutants: some were not killed"
  exit 1
fi
echo "mutants: all killed ($(wc -l < "$build/results.txt"))"
