#!/usr/bin/env bash
# Draw the two mutant rows of a unit (one control line, one data line) and append them to the table.
# usage: draw.sh <unit> [random-seed] [class]
# With a class (control or data) one row of that class is drawn, to replace a row whose line is gone.
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=${1:?usage: draw.sh <unit> [seed]}
seed=${2:-lzf-$unit}
only_class=${3:-}
table=dv/mutants/mutants.tsv
line=$(awk -F'\t' -v u="$unit" '$1 == u' dv/mutants/units.tsv)
[ -n "$line" ] || { echo "unknown unit $unit" >&2; exit 2; }
test_target=$(cut -f2 <<<"$line")
files=$(cut -f3 <<<"$line")
[ "$files" != "-" ] || { echo "unit $unit has no RTL yet" >&2; exit 2; }
if [ -z "$only_class" ] && grep -q -P "^[0-9]+\t$unit\t" "$table"; then
  echo "unit $unit already has rows" >&2
  exit 2
fi

# Fixed operator list: pattern and replacement, tried in this order
operators=(
  ' == @@ != '
  ' != @@ == '
  ' && @@ || '
  ' \|\| @@ && '
  ' & @@ | '
  ' \| @@ & '
  ' < @@ <= '
  ' > @@ >= '
  ' >= @@ > '
  ' \+ 1@@ - 1'
  ' - 1@@ + 1'
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  '~(?!\^)@@'
  '!(?!=)@@'
  ' \^ @@ ~^ '
)

# Does the text hold the operator's pattern (a Perl regular expression)?
holds() {
  PAT="$2" perl -e 'exit(($ARGV[0] =~ /$ENV{PAT}/) ? 0 : 1)' -- "$1"
}

# The text with the first match of the pattern replaced
replace_first() {
  PAT="$2" REP="$3" perl -e '$_ = $ARGV[0]; s/$ENV{PAT}/$ENV{REP}/; print' -- "$1"
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

control_words='valid|ready|state|busy|start|done|grant|_en\b|last|full|empty|count|hold|pending|req|ack|sel|busy|issue|take|free|stall'

# Candidate lines: logic statements holding at least one operator of the list
candidates=$(mktemp)
for f in $files; do
  grep -n -P "^\s*(assign\s|[a-z_][a-z0-9_.\[\]:]*\s*=[^=]|.*\?)" "rtl/$f" \
    | grep -v -P '^\d+:\s*(//|input|output|localparam|parameter|typedef|import|logic|for\s*\()' | grep -v 'unused' \
    | while IFS=: read -r n text; do
        for op in "${operators[@]}"; do
          if holds "$text" "${op%%@@*}"; then
            printf '%s\t%s\t%s\n' "$f" "$n" "$text"
            break
          fi
        done
      done
done > "$candidates"

last_id=$(grep -P -o '^[0-9]+(?=\t)' "$table" | sort -n | tail -n 1)
next_id=$(( ${last_id:-0} + 1 ))

for class in ${only_class:-control data}; do
  if [ $class = control ]; then
    pool=$(grep -P "\t.*($control_words)" "$candidates" || true)
  else
    pool=$(grep -v -P "\t.*($control_words)" "$candidates" || true)
  fi
  [ -n "$pool" ] || { echo "no $class line in $unit" >&2; exit 1; }
  pick=$(shuf -n 1 --random-source=<(random_source "$seed-$class") <<<"$pool")
  f=$(cut -f1 <<<"$pick")
  n=$(cut -f2 <<<"$pick")
  text=$(cut -f3- <<<"$pick")
  applicable=()
  for op in "${operators[@]}"; do
    if holds "$text" "${op%%@@*}"; then applicable+=("$op"); fi
  done
  op=$(printf '%s\n' "${applicable[@]}" | shuf -n 1 --random-source=<(random_source "$seed-$class-op"))
  pat=${op%%@@*}
  rep=${op#*@@}
  old=$(sed -e 's/^[[:space:]]*//' <<<"$text")
  new=$(replace_first "$old" "$pat" "$rep")
  printf '%d\t%s\t%s\trtl/%s\t%d\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$f" "$n" "$old" "$new" "$test_target" >> "$table"
  next_id=$((next_id + 1))
done
rm -f "$candidates"
