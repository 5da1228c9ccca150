#!/usr/bin/env bash
# Runs the proofs of dv/formal (all, or the .sby names given) into the build folder given, several
# tasks at once; fails unless each task ends in PASS within its time limit
# FORMAL_JOBS sets the number of tasks at once (default 4), FORMAL_TIMEOUT the limit of each task in
# seconds (default 3000)
set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 <build folder> [proof.sby ...]" >&2
  exit 2
fi

here="$(cd "$(dirname "$0")" && pwd)"
build="$1"
mkdir -p "$build" || exit 2
build="$(cd "$build" && pwd)"
shift
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-3000}

# Yosys's ABC hangs on a long TMPDIR
export TMPDIR=/tmp

if ! command -v sby >/dev/null 2>&1; then
  echo "FAIL formal: sby not found"
  exit 1
fi
if ! command -v timeout >/dev/null 2>&1; then
  echo "FAIL formal: timeout not found, so no task could be held to its limit"
  exit 1
fi

shopt -s nullglob
if [ $# -gt 0 ]; then
  proofs=()
  for name in "$@"; do
    proofs+=("$here/$(basename "$name" .sby).sby")
  done
else
  proofs=("$here"/*.sby)
fi
if [ ${#proofs[@]} -eq 0 ]; then
  echo "FAIL formal: no .sby file in $here"
  exit 1
fi

# One task: its verdict goes to <label>.result. Only a PASS status within the limit counts;
# UNKNOWN, FAIL, ERROR, TIMEOUT, a missing status and a killed run fail.
run_task() {
  local sby_file=$1 task=$2
  local name label workdir log start seconds status result
  name="$(basename "$sby_file" .sby)"
  label="$name${task:+ $task}"
  workdir="$build/$name${task:+_$task}"
  log="$build/$name${task:+_$task}.log"
  if [ ! -f "$sby_file" ]; then
    echo "FAIL $label: no such proof" > "$workdir.result"
    cat "$workdir.result"
    return
  fi
  start=$(date +%s)
  (cd "$here" && timeout --kill-after=30 "$limit" sby -f -d "$workdir" "$sby_file" $task) >"$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -q "DONE (PASS" "$log"; then
    echo "PASS $label (${seconds} s)" > "$workdir.result"
  else
    if [ $status -eq 124 ] || [ $status -eq 137 ]; then
      result="TIMEOUT after the limit of $limit s"
    else
      result="$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | sed 's/DONE (//')"
    fi
    {
      echo "FAIL $label: ${result:-no result} (${seconds} s), see $log"
      grep -E "failed assertion|counterexample trace" "$log" | sed 's/^/  /'
    } > "$workdir.result"
  fi
  cat "$workdir.result"
}
export -f run_task
export build here limit

# Each task of every file is run and judged on its own
start=$(date +%s)
for sby_file in "${proofs[@]}"; do
  name="$(basename "$sby_file" .sby)"
  tasks=()
  if [ -f "$sby_file" ]; then
    mapfile -t tasks < <(awk '/^\[tasks\]/{t=1;next} /^\[/{t=0} t && NF {print $1}' "$sby_file")
  fi
  [ ${#tasks[@]} -gt 0 ] || tasks=("")
  for task in "${tasks[@]}"; do
    rm -f "$build/$name${task:+_$task}.result"
    printf '%s\0%s\0' "$sby_file" "$task"
  done
done > "$build/tasks.list"
mapfile -t labels < <(tr '\0' '\n' < "$build/tasks.list" | paste - - \
  | while IFS=$'\t' read -r f t; do b=$(basename "$f" .sby); echo "$b${t:+_$t}"; done)

xargs -0 -n 2 -P "$jobs" bash -c 'run_task "$1" "$2" > /dev/null' _ < "$build/tasks.list"

failed=0
for label in "${labels[@]}"; do
  if [ -f "$build/$label.result" ]; then
    cat "$build/$label.result"
    grep -q '^PASS' "$build/$label.result" || failed=$((failed + 1))
  else
    echo "FAIL ${label/_/ }: no result"
    failed=$((failed + 1))
  fi
done

total=${#labels[@]}
echo "formal: $total tasks in $(($(date +%s) - start)) s with $jobs at once"
if [ $failed -ne 0 ]; then
  echo "FAIL formal: $failed of $total tasks"
  exit 1
fi
echo "PASS formal: $total tasks"
