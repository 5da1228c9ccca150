#!/usr/bin/env bash
# Proof that a surviving mutant is equivalent: the mutated line drives only the given nets, and
# in the flattened unit, mapped to single-bit gates and with its dead logic removed, no cell reads
# any of them, so no output of the unit can depend on the line. A second net that must have readers
# checks the query itself.
# usage: run.sh <build folder> <row> <top module> <dead nets> <live net> <file> ...  (files under rtl/)
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:?usage: run.sh <build folder> <row> <top> <dead nets> <live net> <file> ...}
row=${2:?row}
top=${3:?top}
dead=${4:?dead nets}
live=${5:?live net}
shift 5
case $build in /*) ;; *) build=$root/$build ;; esac
work=$build/equiv_m$row
rm -rf "$work"
mkdir -p "$work"
export TMPDIR=/tmp

line=$(awk -F'\t' -v r="$row" '$1 == r' "$root/dv/mutants/mutants.tsv")
[ -n "$line" ] || { echo "FAIL row $row: not in the table"; exit 1; }
old=$(cut -f6 <<<"$line")
file=$(cut -f4 <<<"$line")
grep -q -F -- "$old" "$root/$file" || { echo "FAIL row $row: line gone from $file"; exit 1; }

{
  echo "read_slang --top $top $(for f in "$@"; do printf '%s ' "$root/rtl/$f"; done)"
  echo "hierarchy -top $top"
  echo "proc; flatten; techmap; opt_clean"
  echo "select -assert-any w:$live %co1 c:* %i"
  for net in $dead; do
    echo "select -assert-count 1 w:$net"
    echo "select -assert-none w:$net %co1 c:* %i"
  done
} > "$work/dead.ys"

if timeout "${EQUIV_TIMEOUT:-600}" yosys -q -l "$work/dead.log" "$work/dead.ys" > /dev/null 2>&1; then
  echo "PASS row $row: no cell of $top reads $dead, so the mutant is equivalent"
else
  echo "FAIL row $row: see $work/dead.log"
  exit 1
fi
