#!/usr/bin/env bash
# Proof that a surviving mutant is equivalent, of one of two kinds.
# Dead nets: the mutated line drives only the given nets, and in the flattened unit, mapped to
# single-bit gates and with its dead logic removed, no cell reads any of them, so no output of the
# unit can depend on the line. A second net that must have readers checks the query itself.
# Compare (dead nets given as =, live net as -): the unit is elaborated once from the files as they
# are and once with the row's mutation applied, and every output and flop of the two must be
# proven equal.
# usage: run.sh <build folder> <row> <top module> <dead nets | => <live net | -> <file> ...
# A file is under rtl/ unless its name holds a folder, which is then taken from the top of the tree.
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

source_of() {
  case $1 in */*) echo "$root/$1" ;; *) echo "$root/rtl/$1" ;; esac
}

if [ "$dead" = "=" ]; then
  new=$(cut -f7 <<<"$line")
  recorded=$(cut -f5 <<<"$line")
  mkdir -p "$work/gold" "$work/gate"
  gold_files=()
  gate_files=()
  mutated=""
  for f in "$@"; do
    src=$(source_of "$f")
    [ -f "$src" ] || { echo "FAIL row $row: no file $f"; exit 1; }
    name=$(basename "$src")
    cp "$src" "$work/gold/$name"
    cp "$src" "$work/gate/$name"
    gold_files+=("$work/gold/$name")
    gate_files+=("$work/gate/$name")
    [ "$src" = "$root/$file" ] && mutated=$work/gate/$name
  done
  [ -n "$mutated" ] || { echo "FAIL row $row: $file is not among the proof's files"; exit 1; }

  # The mutation as the mutant run applies it: the equal line nearest the recorded number
  best=""
  for n in $(awk -v old="$old" '{ t = $0; sub(/^[ \t]+/, "", t); if (t == old) print NR }' "$mutated"); do
    if [ -z "$best" ] || [ $(( (n - recorded) * (n - recorded) )) -lt $(( (best - recorded) * (best - recorded) )) ]; then
      best=$n
    fi
  done
  [ -n "$best" ] || { echo "FAIL row $row: line gone from $file"; exit 1; }
  OLD="$old" NEW="$new" LINE=$best perl -i -pe 'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' "$mutated"
  if cmp -s "$mutated" "$work/gold/$(basename "$mutated")"; then
    echo "FAIL row $row: the mutation changed nothing in $file"
    exit 1
  fi

  # Both elaborations flattened, then paired by name; every pair must be proven equal
  {
    echo "read_slang --top $top ${gold_files[*]}"
    echo "hierarchy -top $top"
    echo "proc; flatten; opt_clean"
    echo "rename $top gold"
    echo "design -stash gold"
    echo "read_slang --top $top ${gate_files[*]}"
    echo "hierarchy -top $top"
    echo "proc; flatten; opt_clean"
    echo "rename $top gate"
    echo "design -stash gate"
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "select -assert-any t:\$equiv"
    echo "equiv_simple -seq 5"
    echo "equiv_induct"
    echo "equiv_status -assert"
  } > "$work/compare.ys"

  if timeout "${EQUIV_TIMEOUT:-600}" yosys -q -l "$work/compare.log" "$work/compare.ys" > /dev/null 2>&1; then
    echo "PASS row $row: $top with the mutation is proven equal to $top without it"
  else
    echo "FAIL row $row: see $work/compare.log"
    exit 1
  fi
  exit 0
fi

{
  echo "read_slang --top $top $(for f in "$@"; do printf '%s ' "$(source_of "$f")"; done)"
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
