#!/usr/bin/env bash
# Draw mutant rows of a unit and append them to the table.
# usage: draw.sh [--since <commit> | --lines <list>] [--rows <n>] <unit> [random-seed] [class] [file]
# Without a class, every file of the unit that has no control row or no data row in the table gets
# one of each missing class, drawn from that file. With a class, exactly one row of that class is
# drawn, from the file given or else from all the unit's files, to replace a row whose line is gone.
# --since and --lines restrict the draw to a set of lines: those added or changed in the working
# tree since the commit, or those of the list (lines of file:line or file:first-last, names under
# rtl/). Every file of the unit with lines in the set then gets one row of each class, or of the
# class given, whether or not it already has rows. --rows draws that many rows of each class and
# file, each from the lines not yet drawn.
set -euo pipefail
cd "$(dirname "$0")/../.."

usage='usage: draw.sh [--since <commit> | --lines <list>] [--rows <n>] <unit> [seed] [class] [file]'
since=""
line_list=""
rows=1
positional=()
while [ $# -gt 0 ]; do
  case $1 in
    --since) since=${2:?$usage}; shift 2 ;;
    --lines) line_list=${2:?$usage}; shift 2 ;;
    --rows) rows=${2:?$usage}; shift 2 ;;
    --*) echo "$usage" >&2; exit 2 ;;
    *) positional+=("$1"); shift ;;
  esac
done
set -- "${positional[@]+"${positional[@]}"}"
if [ -n "$since" ] && [ -n "$line_list" ]; then
  echo "give --since or --lines, not both" >&2
  exit 2
fi
[[ $rows =~ ^[1-9][0-9]*$ ]] || { echo "--rows takes a count from 1" >&2; exit 2; }

unit=${1:?$usage}
seed=${2:-lzf-$unit}
only_class=${3:-}
only_file=${4:-}
table=dv/mutants/mutants.tsv
line=$(awk -F'\t' -v u="$unit" '$1 == u' dv/mutants/units.tsv)
[ -n "$line" ] || { echo "unknown unit $unit" >&2; exit 2; }
unit_test=$(cut -f2 <<<"$line")
files=$(cut -f3 <<<"$line")
top_test=$(cut -f4 <<<"$line")
[ "$files" != "-" ] || { echo "unit $unit has no RTL yet" >&2; exit 2; }
case $only_class in '' | control | data) ;; *) echo "class is control or data" >&2; exit 2 ;; esac
if [ -n "$only_file" ] && ! grep -q -w -F "$only_file" <<<"$files"; then
  echo "$only_file is not a file of unit $unit" >&2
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
  ' \+ (?!1)@@ - '
  ' - (?!1)@@ + '
)

# Used only on a line that holds none of the operators above: the condition of an if negated, or
# the value of an assignment or port inverted
fallback_operators=(
  '\bif \((?!!)@@if (!'
  '(?<=[\w\]\)]) (<?)= (?=[\w({])@@ $1= ~'
  '^(\.\w+\s*)\((?=[\w{])@@$1(~'
)

# Does the text hold the operator's pattern (a Perl regular expression)?
holds() {
  PAT="$2" perl -e 'exit(($ARGV[0] =~ /$ENV{PAT}/) ? 0 : 1)' -- "$1"
}

# The text with the first match of the pattern replaced ($1 in the replacement is the first group)
replace_first() {
  PAT="$2" REP="$3" perl -e '$_ = $ARGV[0]; my $r = $ENV{REP}; s/$ENV{PAT}/my $g = $1 \/\/ ""; (my $t = $r) =~ s{\$1}{$g}; $t/e; print' -- "$1"
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

control_words='valid|ready|state|busy|start|done|grant|_en\b|last|full|empty|count|hold|pending|req|ack|sel|busy|issue|take|free|stall'
# Branch conditions, enables, resets and legality checks count as control too
control_words="$control_words|\\bif \\(|\\ben\\b|_ok\\b|legal|rst_n"

# Statements that can be drawn: continuous and blocking assignments, lines with a conditional
# operator, nonblocking assignments, if conditions, returns and input port connections (an output
# port or a parameter is never mutated)
statement='\s*(assign\s|[a-z_][a-z0-9_.\[\]:]*\s*=[^=]|.*\?|[a-z_][a-z0-9_.\[\]:+*]*\s*<=|(end else )?if \(|return\s|\.\w+\s*\()'

# Candidate lines of one file: file, line number and text
candidates_of() {
  local f=$1
  # Declarations of constants and types are skipped to their closing semicolon
  perl -ne 'if ($in) { $in = !/;/; next } if (/^\s*(localparam|parameter|typedef)\b/) { $in = !/;/; next } print "$.:$_"' "rtl/$f" \
    | grep -P "^\d+:$statement" \
    | grep -v -P '^\d+:\s*(//|input|output|localparam|parameter|typedef|import|logic|for\s*\()' | grep -v 'unused' \
    | grep -v -P '^\d+:\s*\.(clk|rst_n|q|[A-Z]\w*|\w+_o)\s*\(' \
    | while IFS=: read -r n text; do
        local op kept=""
        for op in "${operators[@]}"; do
          if holds "$text" "${op%%@@*}"; then kept=1; break; fi
        done
        if [ -z "$kept" ]; then
          local trimmed
          trimmed=$(sed -e 's/^[[:space:]]*//' <<<"$text")
          for op in "${fallback_operators[@]}"; do
            if holds "$trimmed" "${op%%@@*}"; then kept=1; break; fi
          done
        fi
        [ -z "$kept" ] || printf '%s\t%s\t%s\n' "$f" "$n" "$text"
      done
}

# The line set of a restricted draw: file and line number, one pair a line
line_set=""
if [ -n "$since" ]; then
  git rev-parse --verify -q "$since^{commit}" > /dev/null || { echo "no commit $since" >&2; exit 2; }
  line_set=$(for f in $files; do
    # Hunk headers of a diff without context give the new lines as +first,count
    git diff -U0 --no-color "$since" -- "rtl/$f" \
      | F=$f perl -ne 'if (/^@@ -\S+ \+(\d+)(?:,(\d+))? @@/) { my $c = $2 // 1; print "$ENV{F}\t$_\n" for $1 .. $1 + $c - 1 }'
  done)
elif [ -n "$line_list" ]; then
  [ -f "$line_list" ] || { echo "no line list $line_list" >&2; exit 2; }
  line_set=$(perl -ne 's/#.*//; next unless /\S/;
    /^\s*(?:rtl\/)?([\w.]+):(\d+)(?:-(\d+))?\s*$/ or die "bad line in the list: $_";
    print "$1\t$_\n" for $2 .. ($3 // $2)' "$line_list")
fi
restricted() { [ -n "$since" ] || [ -n "$line_list" ]; }
if restricted && [ -z "$line_set" ]; then
  echo "no line of unit $unit in the set" >&2
  exit 1
fi

# Candidates of one file, within the line set of a restricted draw
candidates_in() {
  local f=$1
  if restricted; then
    candidates_of "$f" | awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } (($1 "\t" $2) in keep)' \
      <(printf '%s\n' "$line_set") -
  else
    candidates_of "$f"
  fi
}

pool_of() {
  local class=$1
  if [ "$class" = control ]; then
    grep -P "^[^\t]*\t[^\t]*\t.*($control_words)" || true
  else
    grep -v -P "^[^\t]*\t[^\t]*\t.*($control_words)" || true
  fi
}

# Row numbers are never reused: the table's header keeps the last one drawn
last_id=$( (grep -P -o '^[0-9]+(?=\t)' "$table"; grep -P -o '^# last row: \K[0-9]+' "$table") | sort -n | tail -n 1)
next_id=$(( ${last_id:-0} + 1 ))

# Append one row drawn from the pool, with random streams named by the key
draw_row() {
  local class=$1 pool=$2 key=$3
  local pick f n text old new op pat rep
  pick=$(shuf -n 1 --random-source=<(random_source "$key") <<<"$pool")
  last_pick=$pick
  f=$(cut -f1 <<<"$pick")
  n=$(cut -f2 <<<"$pick")
  text=$(cut -f3- <<<"$pick")
  old=$(sed -e 's/^[[:space:]]*//' <<<"$text")
  local applicable=()
  for op in "${operators[@]}"; do
    if holds "$text" "${op%%@@*}"; then applicable+=("$op"); fi
  done
  if [ ${#applicable[@]} -eq 0 ]; then
    for op in "${fallback_operators[@]}"; do
      if holds "$old" "${op%%@@*}"; then applicable+=("$op"); fi
    done
  fi
  op=$(printf '%s\n' "${applicable[@]}" | shuf -n 1 --random-source=<(random_source "$key-op"))
  pat=${op%%@@*}
  rep=${op#*@@}
  new=$(replace_first "$old" "$pat" "$rep")
  printf '%d\t%s\t%s\trtl/%s\t%d\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$f" "$n" "$old" "$new" \
    "$unit_test" "$top_test" >> "$table"
  echo "drew row $next_id: $class line $n of rtl/$f"
  if grep -q '^# last row: ' "$table"; then
    sed -i "s/^# last row: .*/# last row: $next_id/" "$table"
  else
    sed -i "1a # last row: $next_id" "$table"
  fi
  next_id=$((next_id + 1))
}

# Append the given number of rows, each from the pool less the lines drawn before it; the first
# row keeps the plain key, so a draw of one row is the same as before the count existed
draw_rows() {
  local class=$1 pool=$2 key=$3 k
  for ((k = 1; k <= rows; k++)); do
    if [ -z "$pool" ]; then
      echo "no more $class lines for row $k of key $key" >&2
      return 1
    fi
    if [ "$k" -eq 1 ]; then
      draw_row "$class" "$pool" "$key"
    else
      draw_row "$class" "$pool" "$key-$k"
    fi
    pool=$(grep -v -x -F "$last_pick" <<<"$pool" || true)
  done
}

status=0
if restricted && [ -z "$only_class" ]; then
  # Every file with lines in the set, each class
  for f in ${only_file:-$files}; do
    cut -f1 <<<"$line_set" | grep -q -x -F "$f" || continue
    for class in control data; do
      pool=$(candidates_in "$f" | pool_of "$class")
      if [ -z "$pool" ]; then
        echo "no $class line in the given lines of rtl/$f" >&2
        status=1
        continue
      fi
      draw_rows "$class" "$pool" "$seed-$f-$class" || status=1
    done
  done
elif [ -n "$only_class" ]; then
  # One replacement row, from the file given or the whole unit
  pool=$(for f in ${only_file:-$files}; do candidates_in "$f"; done | pool_of "$only_class")
  [ -n "$pool" ] || { echo "no $only_class line in ${only_file:-$unit}" >&2; exit 1; }
  if [ -n "$only_file" ]; then
    draw_rows "$only_class" "$pool" "$seed-$only_file-$only_class" || status=1
  else
    draw_rows "$only_class" "$pool" "$seed-$only_class" || status=1
  fi
else
  # The missing classes of every file
  for f in $files; do
    for class in control data; do
      if awk -F'\t' -v f="rtl/$f" -v c="$class" '$1 ~ /^[0-9]+$/ && $4 == f && $3 == c { found = 1 } END { exit !found }' "$table"; then
        continue
      fi
      # Classes that a file cannot have, with the reason in no_rows.tsv
      if awk -F'\t' -v f="$f" -v c="$class" '$1 == f && $2 == c { found = 1 } END { exit !found }' dv/mutants/no_rows.tsv; then
        continue
      fi
      pool=$(candidates_of "$f" | pool_of "$class")
      if [ -z "$pool" ]; then
        echo "no $class line in rtl/$f" >&2
        status=1
        continue
      fi
      draw_row "$class" "$pool" "$seed-$f-$class"
    done
  done
fi
exit $status
