#!/usr/bin/env bash
# Generate, compile and run the ordering models; fails on any error, deadlock
# or run that does not decide within its limit.
# Usage: dv/murphi/run.sh [build folder] [short|long|all]
#   default build/murphi and short; make model runs short, make model-long long
# MURPHI_TIME_LIMIT is the CPU time of one checker in seconds (default 300),
# MURPHI_THREADS its threads (default 1), and MURPHI_ONLY runs only the
# variants whose name starts with it.
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/murphi}
set_wanted=${2:-short}
case $set_wanted in
  short | long | all) ;;
  *)
    echo "FAIL murphi models: unknown set $set_wanted (short, long or all)"
    exit 1
    ;;
esac
mkdir -p "$build"
build=$(cd "$build" && pwd)
limit=${MURPHI_TIME_LIMIT:-300}
threads=${MURPHI_THREADS:-1}
only=${MURPHI_ONLY:-}
optimize=-O2
failed=0
runs=0
TIMEFORMAT='%R %U %S'
script_begin=$(date +%s)

# The limit is CPU time, so that a loaded machine does not decide the verdict.
# A checker that the machine starves is stopped at four times the limit of
# wall time, and that is a failure as well.
wall_limit=$((limit * 4))

# CPU seconds, user and system, from the last line of a time report
cpu_seconds() {
  tail -n 1 "$1" | awk '{ printf "%.0f", $2 + $3 }'
}

# variant SET NAME MODEL EXPECT 'CONSTANT=VALUE ...' [MESSAGE]
# SET is short for make model and long for make model-long. EXPECT is pass
# for the shipped rules, or fail for a seeded fault that the model must
# catch, with MESSAGE in its error when given. The setting -liveness drops
# the liveness property, whose fixpoint over a large state set takes longer
# than the search itself, and a setting -O0, -O1 or -O2 compiles the variant
# at that level instead of the one of its group.
variant() {
  set=$1
  name=$2
  model=$3
  expect=$4
  settings=$5
  message=${6:-}
  if [ "$set_wanted" != all ] && [ "$set" != "$set_wanted" ]; then
    return
  fi
  case $name in
    "$only"*) ;;
    *) return ;;
  esac
  runs=$((runs + 1))
  level=$optimize
  source="$build/$name.m"
  if ! cp "$here/$model" "$source"; then
    echo "FAIL $name: no model $model"
    failed=1
    return
  fi
  for setting in $settings; do
    case $setting in
      -liveness)
        sed -i '/^liveness/,/;$/d' "$source"
        continue
        ;;
      -O*)
        level=$setting
        continue
        ;;
    esac
    constant=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $constant: " "$source"; then
      echo "FAIL $name: no constant $constant in $model"
      failed=1
      return
    fi
    sed -i "s/^  $constant: .*;/  $constant: $value;/" "$source"
  done

  if ! { time (
        rumur --threads "$threads" --deadlock-detection stuck --set-capacity 1000000000 \
          --output "$build/$name.c" "$source" > "$build/$name.gen.log" 2>&1 &&
        gcc -std=gnu11 "$level" -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
          > "$build/$name.cc.log" 2>&1
      ) ; } 2> "$build/$name.build.time"; then
    echo "FAIL $name: generation or compilation failed (see $build/$name.*.log)"
    failed=1
    return
  fi
  build_seconds=$(cpu_seconds "$build/$name.build.time")

  { time (
      ulimit -t "$limit"
      timeout "$wall_limit" "$build/$name" > "$build/$name.log" 2>&1
    ) ; } 2> "$build/$name.time"
  status=$?
  cpu=$(cpu_seconds "$build/$name.time")
  wall=$(tail -n 1 "$build/$name.time" | awk '{ printf "%.0f", $1 }')
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log")
  caught=$(sed -n '/error trace for the error/{n;n;p;}' "$build/$name.log" |
    sed 's/^[[:space:]]*//' | head -n 1)
  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: no result within $wall_limit s of wall time ($cpu s CPU)"
    failed=1
  elif [ "$status" -eq 152 ] || [ "$status" -eq 137 ]; then
    echo "FAIL $name: no result within $limit s of CPU time"
    failed=1
  elif [ "$status" -ge 128 ]; then
    echo "FAIL $name: checker stopped by signal $((status - 128)) (see $build/$name.log)"
    failed=1
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
      echo "PASS $name: $states states in $cpu s CPU ($wall s wall, $build_seconds s CPU to build)"
      if [ $((cpu * 2)) -gt "$limit" ]; then
        echo "WARN $name: more than half of its $limit s limit"
      fi
    else
      echo "FAIL $name: ${caught:-no verdict in $build/$name.log}"
      failed=1
    fi
  else
    if [ "$status" -ne 0 ] && grep -q "error(s) found" "$build/$name.log" &&
       [ -n "$caught" ] &&
       { [ -z "$message" ] || printf '%s\n' "$caught" | grep -qF -- "$message"; }; then
      echo "PASS $name: seeded fault caught in $cpu s CPU ($build_seconds s CPU to build, $caught)"
    elif [ -n "$caught" ]; then
      echo "FAIL $name: caught by another error ($caught)"
      failed=1
    else
      echo "FAIL $name: seeded fault not caught"
      failed=1
    fi
  fi
}

# make model: the seeded faults and the smaller runs. Here building takes
# longer than checking, so the faults, which are caught within seconds,
# compile with -O0 and the runs with -O1.
optimize=-O0

# Message model: at most two reads and one write, or one read and two
# writes, per round (a round ends when everything has drained)
variant short msg_host_r2w1 lzf_order_msg.m pass "-O1 MAXR=2 MAXW=1"
variant short msg_errors_r2w1 lzf_order_msg.m pass "-O1 WAITS=false ERRORS=true MAXR=2 MAXW=1"
variant short msg_map_errors_r1w1 lzf_order_msg.m pass \
  "-O1 MAP_CHANGES=true ERRORS=true MAXR=1 MAXW=1"
variant short msg_fault_r1 lzf_order_msg.m fail "FIX_R1=false MAXR=1 MAXW=2"
variant short msg_fault_r2 lzf_order_msg.m fail "FIX_R2=false MAXR=1 MAXW=2"
variant short msg_fault_hold lzf_order_msg.m fail "-O1 FIX_HOLD=false MAP_CHANGES=true MAXR=1 MAXW=2"

# Pipeline model
variant short pipe_fault_hit_copy lzf_order_pipe.m fail "FIX_HIT_COPY=false"
variant short pipe_fault_grant_drop lzf_order_pipe.m fail "FIX_GRANT_DROP=false"

# Pause model: write pausing in the read and job path, reads without end
variant short pause_writes lzf_order_pause.m pass "-O1 PAUSE_WRITES=true PAUSE_INIT=2 MAXW=1"
variant short pause_fault_count lzf_order_pause.m fail \
  "FIX_COUNT_AT_OR_ABOVE=false PAUSE_WRITES=true PAUSE_INIT=2 MAXW=1" "lends at most PAUSE_READS"
variant short pause_fault_own_line_hit lzf_order_pause.m fail \
  "FIX_OWN_LINE_HIT=false" "passed by at most one job command"
variant short pause_fault_restore_hold lzf_order_pause.m fail \
  "FIX_RESTORE_HOLD=false HOST=false REWRITES=true" "row that the running job programs"
variant short pause_fault_restore_retry lzf_order_pause.m fail \
  "FIX_RETRY_HOLD=false HOST=false REWRITES=true ERRORS=true" "row that the running job programs"
variant short pause_fault_program_retry lzf_order_pause.m fail \
  "FIX_PROGRAM_RETRY_HOLD=false ERRORS=true MAXW=1" "row that the running job programs"
variant short pause_fault_pair lzf_order_pause.m fail \
  "FIX_PAIR=false MAXW=1" "senses of a verify pair"
variant short pause_fault_lend_first lzf_order_pause.m fail \
  "FIX_LEND_FIRST=false MAXW=1" "passed by at most one job command"

# Bank model: two banks, one job holding its bank, reads of both banks
# through the one sense stream, parked reads
variant short bank_fault_fill_hold lzf_order_bank.m fail \
  "FIX_FILL_SERVE=false MAXW=1" "program's line parked once its fill has merged"
variant short bank_fault_park_pick lzf_order_bank.m fail \
  "FIX_PARK_PICK=false HOST=false REWRITES=true NRSLOT=3 PARK_LIMIT=2 READS0=false" \
  "never passed at a pause point"
variant short bank_fault_done_decide lzf_order_bank.m fail \
  "FIX_DONE_DECIDE=false HOST=false MOVES=true" "never written to its line"
variant short bank_fault_park_sum lzf_order_bank.m fail \
  "FIX_PARK_SUM=false HOST=false MOVES=true" "never written to its line"
variant short bank_fault_source_first lzf_order_bank.m fail \
  "FIX_SOURCE_FIRST=false MAXW=1" "source sense is passed by no host read"

# make model-long: the larger runs, and the one seeded fault that needs a
# wrap move deep in the search
optimize=-O2

variant long msg_host_r1w2 lzf_order_msg.m pass "MAXR=1 MAXW=2"
variant long msg_errors_r1w2 lzf_order_msg.m pass "WAITS=false ERRORS=true MAXR=1 MAXW=2"
variant long msg_map_r2w1 lzf_order_msg.m pass "MAP_CHANGES=true MAXR=2 MAXW=1"
variant long msg_map_r1w2 lzf_order_msg.m pass "MAP_CHANGES=true MAXR=1 MAXW=2"

variant long pipe lzf_order_pipe.m pass ""
variant long pipe_fault_done_bubble lzf_order_pipe.m fail "FIX_DONE_BUBBLE=false"

variant long pause_host lzf_order_pause.m pass ""
variant long pause_host_ids lzf_order_pause.m pass "NID=2 MAXW=1"
variant long pause_errors lzf_order_pause.m pass "ERRORS=true MAXW=1"
variant long pause_moves lzf_order_pause.m pass "MOVES=true MAXW=1"
variant long pause_rewrites lzf_order_pause.m pass "REWRITES=true MAXW=1"
variant long pause_maint_errors lzf_order_pause.m pass "HOST=false MOVES=true REWRITES=true ERRORS=true"

variant long bank_host lzf_order_bank.m pass "HOST0=true R_WINDOWS=true MAXW=1"
variant long bank_host_two_writes lzf_order_bank.m pass "MAXW=2 RERUNS=false"
variant long bank_errors lzf_order_bank.m pass "ERRORS=true MAXW=1 RERUNS=false"
variant long bank_moves_ids lzf_order_bank.m pass "HOST=false MOVES=true NID=2"
variant long bank_moves_errors lzf_order_bank.m pass "HOST=false MOVES=true ERRORS=true"
variant long bank_restore_parked lzf_order_bank.m pass \
  "HOST=false REWRITES=true NRSLOT=3 PARK_LIMIT=2 READS0=false"

seconds=$(($(date +%s) - script_begin))
if [ "$runs" -eq 0 ]; then
  echo "FAIL murphi models: no variant in set $set_wanted${only:+ starting with $only}"
  exit 1
fi
if [ "$failed" -ne 0 ]; then
  echo "FAIL murphi models ($set_wanted): $runs runs in $seconds s"
  exit 1
fi
echo "PASS murphi models ($set_wanted): $runs runs in $seconds s"
