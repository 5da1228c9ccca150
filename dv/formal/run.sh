#!/usr/bin/env bash
# Runs the proofs of dv/formal (all, or the .sby names given) into the build folder given; fails
# unless each task ends in PASS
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

# Yosys's ABC hangs on a long TMPDIR
export TMPDIR=/tmp

if ! command -v sby >/dev/null 2>&1; then
  echo "FAIL formal: sby not found"
  exit 1
fi

shopt -s nullglob
if [ $# -gt 0 ]; then
  proofs=()
  for name in "$@"; do
    proofs+=("$here/$(basename "$name")")
  done
else
  proofs=("$here"/*.sby)
fi
if [ ${#proofs[@]} -eq 0 ]; then
  echo "FAIL formal: no .sby file in $here"
  exit 1
fi

failed=0
total=0

for sby_file in "${proofs[@]}"; do
  name="$(basename "$sby_file" .sby)"
  if [ ! -f "$sby_file" ]; then
    echo "FAIL $name: no such proof"
    failed=$((failed + 1))
    total=$((total + 1))
    continue
  fi

  # Each task of the file is run and judged on its own
  mapfile -t tasks < <(awk '/^\[tasks\]/{t=1;next} /^\[/{t=0} t && NF {print $1}' "$sby_file")
  if [ ${#tasks[@]} -eq 0 ]; then
    tasks=("")
  fi

  for task in "${tasks[@]}"; do
    total=$((total + 1))
    label="$name${task:+ $task}"
    workdir="$build/$name${task:+_$task}"
    log="$build/$name${task:+_$task}.log"
    start=$(date +%s)
    (cd "$here" && sby -f -d "$workdir" "$sby_file" $task) >"$log" 2>&1
    status=$?
    seconds=$(($(date +%s) - start))

    # Only a PASS status counts; UNKNOWN, FAIL, ERROR and a missing status fail
    if [ $status -eq 0 ] && grep -q "DONE (PASS" "$log"; then
      echo "PASS $label (${seconds} s)"
    else
      result="$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | sed 's/DONE (//')"
      echo "FAIL $label: ${result:-no result} (${seconds} s), see $log"
      grep -E "failed assertion|counterexample trace" "$log" | sed 's/^/  /'
      failed=$((failed + 1))
    fi
  done
done

if [ $failed -ne 0 ]; then
  echo "FAIL formal: $failed of $total tasks"
  exit 1
fi
echo "PASS formal: $total tasks"
