#!/usr/bin/env bash
# Apply each mutant of the enabled units to a copy of the tree and run its unit test and its
# top-level test.
# usage: run.sh <build folder> [jobs] [row id ...]
# A test catches a mutant when it reports FAIL (its own cycle watchdog included) or an assertion
# or $error fires in simulation. A build error is not a catch. No run is held to a wall-clock
# limit: the cycle watchdogs of the testbenches end every simulation. A row is
# killed only when both of its tests catch it. A row of equivalent.tsv runs its equivalence proof
# instead, and a row of waived.tsv (at most two) that survives is reported as WAIVED. A row whose
# line is gone is reported as GONE and fails the run until it is replaced. A row whose tenth
# column is 2 runs its top-level test in the two-bank build (BANKS=2 of run_top.sh).
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:?usage: run.sh <build folder> [jobs] [row id ...]}
jobs=${2:-4}
shift $(( $# < 2 ? $# : 2 ))
only_rows=" $* "
case $build in /*) ;; *) build=$root/$build ;; esac
mkdir -p "$build"
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/ci_units.txt
# Lines of a simulation log that report a failed assertion or $error, from the tool include
fail_pattern=${SIM_FAIL_PATTERN:-$(make -s --no-print-directory -f "$root/tools/tools.mk" -f - print <<'MAKE'
print:
	@echo '$(SIM_FAIL_PATTERN)'
MAKE
)}
# Files that a simulation writes in the folder it runs from, left out of each copy
temp_patterns=${SIM_TEMP_PATTERNS:-$(make -s --no-print-directory -f "$root/tools/tools.mk" -f - print <<'MAKE'
print:
	@echo '$(SIM_TEMP_PATTERNS)'
MAKE
)}
if [ -z "$temp_patterns" ]; then
  echo "mutants: FAIL, no pattern for the simulator's temporary files"
  exit 1
fi
if [ -z "$fail_pattern" ]; then
  echo "mutants: FAIL, no pattern for the simulator's failure lines"
  exit 1
fi

# Verdict of one test from its exit status and its simulation log
verdict() {
  local rc=$1 log=$2 own=$3
  if [ -f "$log" ] && grep -q -E "$own|$fail_pattern" "$log"; then
    echo CAUGHT
  elif [ "$rc" -eq 0 ]; then
    echo SURVIVED
  elif [ -f "$log" ] && grep -q -E ': error:|^%Error' "$log"; then
    echo BUILD-ERROR
  else
    echo NO-VERDICT
  fi
}

# Run a command until it ends or its log shows a catch; a run is stopped at its first catch,
# because a mutant's failures tend to repeat until the cycle watchdog
watch_run() {
  local log=$1 own=$2
  shift 2
  setsid "$@" &
  local pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    sleep 1
    if [ -f "$log" ] && grep -q -E "$own|$fail_pattern" "$log"; then
      kill -TERM -- -"$pid" 2>/dev/null
      wait "$pid"
      return 0
    fi
  done
  wait "$pid"
}

run_one() {
  local id=$1 unit=$2 class=$3 file=$4 line=$5 old=$6 new=$7 unit_test=$8 top_test=$9 banks=${10:-1}
  local copy=$build/work/m$id
  local logs=$build/logs/m$id
  unset MAKEFLAGS MFLAGS MAKELEVEL
  rm -rf "$copy" "$logs"
  mkdir -p "$copy" "$logs"
  # Runs of other rows leave the simulator's temporary files in the root while it is copied
  local temp_excludes=() pattern
  set -f
  for pattern in $temp_patterns; do temp_excludes+=("--exclude=$pattern"); done
  set +f
  (cd "$root" && tar -cf - --exclude=./build --exclude=./.git "${temp_excludes[@]}" \
    --warning=no-file-changed .) | tar -xf - -C "$copy"

  # A row proven equivalent runs its proof in place of the tests
  local proof
  proof=$(awk -F'\t' -v r="$id" '$1 == r' "$root/dv/mutants/equivalent.tsv")
  if [ -n "$proof" ]; then
    local p_top p_dead p_live p_files
    IFS=$'\t' read -r _ p_top p_dead p_live p_files <<<"$proof"
    if bash "$root/dv/mutants/equiv/run.sh" "$build" "$id" "$p_top" "$p_dead" "$p_live" $p_files \
      > "$logs/equiv.log" 2>&1; then
      printf '%s\t%s\t%s\t%s\t-\t-\tEQUIVALENT\n' "$id" "$unit" "$class" "$file"
    else
      printf '%s\t%s\t%s\t%s\t-\t-\tPROOF-FAILED\n' "$id" "$unit" "$class" "$file"
    fi
    rm -rf "$copy"
    return
  fi

  # The line is found by its text; the recorded number picks among equal lines
  local hits n best=""
  hits=$(awk -v old="$old" '{ t = $0; sub(/^[ \t]+/, "", t); if (t == old) print NR }' "$copy/$file")
  if [ -z "$hits" ]; then
    printf '%s\t%s\t%s\t%s\t-\t-\tGONE\n' "$id" "$unit" "$class" "$file"
    rm -rf "$copy"
    return
  fi
  for n in $hits; do
    if [ -z "$best" ] || [ $(( (n - line) * (n - line) )) -lt $(( (best - line) * (best - line) )) ]; then
      best=$n
    fi
  done
  OLD="$old" NEW="$new" LINE=$best perl -i -pe 'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' "$copy/$file"

  # Unit test (the top level has none)
  local unit_verdict=NONE rc
  if [ "$unit_test" != "-" ]; then
    watch_run "$copy/build/unit/${unit_test#test-}/run.log" '^FAIL' \
      make -C "$copy" "$unit_test" BUILD="$copy/build" > "$logs/unit_make.log" 2>&1
    rc=$?
    cp "$copy/build/unit/${unit_test#test-}/run.log" "$logs/unit.log" 2>/dev/null
    unit_verdict=$(verdict "$rc" "$logs/unit.log" '^FAIL')
  fi

  # Top-level test, seed 1 unless the row gives one (name:seed)
  local top_name=${top_test%%:*} top_seed=1
  [ "$top_name" = "$top_test" ] || top_seed=${top_test#*:}
  # The bank count of the top-level build is 1 or 2, and anything else leaves the row without
  # a verdict rather than letting run_top.sh's refusal count as a catch
  local top_cycles top_dir=top
  case $banks in
    1) ;;
    2) top_dir=top_banks ;;
    *)
      printf '%s\t%s\t%s\t%s\t%s\t-\tNO-VERDICT\n' "$id" "$unit" "$class" "$file" "$unit_verdict"
      rm -rf "$copy"
      return
      ;;
  esac
  top_cycles=$(awk -F'\t' -v t="$top_name" '$1 == t { print $2 }' "$root/dv/mutants/top_cycles.tsv")
  top_cycles=${top_cycles:-3000000}
  BANKS=$banks BUILD="$copy/build" PLUSARGS="+TIMEOUT=$top_cycles" \
    watch_run "$copy/build/$top_dir/sim/$top_name.$top_seed/run.log" \
    "^FAIL: $top_name" bash "$copy/dv/tb/run_top.sh" "$top_name" "$top_seed" > "$logs/top_run.log" 2>&1
  rc=$?
  cp "$copy/build/$top_dir/sim/$top_name.$top_seed/run.log" "$logs/top.log" 2>/dev/null
  local top_verdict
  top_verdict=$(verdict "$rc" "$logs/top.log" "^FAIL: $top_name")

  local row=SURVIVED
  if [ "$top_verdict" = CAUGHT ] && [[ $unit_verdict =~ ^(CAUGHT|NONE)$ ]]; then
    row=KILLED
  elif [[ "$unit_verdict $top_verdict" =~ BUILD-ERROR ]]; then
    row=BUILD-ERROR
  elif grep -q -P "^$id\t" "$root/dv/mutants/waived.tsv"; then
    row=WAIVED
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$unit_verdict" "$top_verdict" "$row"
  rm -rf "$copy"
}
export -f run_one verdict watch_run
export build root fail_pattern temp_patterns

start=$SECONDS
grep -P '^[0-9]+\t' "$table" | while IFS=$'\t' read -r id unit class file line old new unit_test top_test banks; do
  grep -qx "$unit" "$enabled" || continue
  [ "$only_rows" = "  " ] || [[ $only_rows == *" $id "* ]] || continue
  printf '%s\0' "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$unit_test" "$top_test" "${banks:-1}"
done | xargs -0 -n 10 -P "$jobs" bash -c 'run_one "$@"' _ | sort -n > "$build/results.tsv"
rmdir "$build/work" 2>/dev/null

{
  printf 'row\tunit\tclass\tfile\tunit test\ttop-level test\trow\n'
  cat "$build/results.tsv"
} | column -t -s $'\t'

rows=$(wc -l < "$build/results.tsv")
count() { awk -F'\t' "$1" "$build/results.tsv" | wc -l; }
echo "mutants: $rows rows in $((SECONDS - start)) s with $jobs jobs;" \
  "caught by the unit test $(count '$5 == "CAUGHT"'), by the top-level test $(count '$6 == "CAUGHT"')," \
  "killed (both) $(count '$7 == "KILLED"')"
if [ "$rows" -eq 0 ]; then
  echo "mutants: FAIL, no row ran"
  exit 1
fi
gone=$(count '$7 == "GONE"')
if [ "$gone" -ne 0 ]; then
  echo "mutants: $gone row(s) GONE: their lines changed. Remove each from the table and draw its"
  echo "replacement with dv/mutants/draw.sh <unit> <new seed> <class> <file> (doc/mutants.rst)."
fi
echo "mutants: proven equivalent $(count '$7 == "EQUIVALENT"'), waived $(count '$7 == "WAIVED"')"
waivers=$(grep -c -P '^[0-9]+\t' "$root/dv/mutants/waived.tsv")
if [ "$waivers" -gt 2 ]; then
  echo "mutants: FAIL, $waivers rows waived, at most 2 may be"
  exit 1
fi
if [ "$(count '$7 !~ /^(KILLED|EQUIVALENT|WAIVED)$/')" -ne 0 ]; then
  echo "mutants: FAIL, not killed: $(awk -F'\t' '$7 !~ /^(KILLED|EQUIVALENT|WAIVED)$/ { printf "%s ", $1 }' "$build/results.tsv")"
  exit 1
fi
echo "mutants: PASS, every row killed, proven equivalent or waived"
