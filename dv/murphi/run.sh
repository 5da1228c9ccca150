#!/bin/sh
# Generate, compile and run the ordering models; fails on any error or deadlock.
# Usage: dv/murphi/run.sh [build folder]   (default build/murphi)
# MURPHI_THREADS sets the checker threads (default: every core), MURPHI_ONLY
# runs only the variants whose name starts with it.
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/murphi}
mkdir -p "$build"
build=$(cd "$build" && pwd)
limit=${MURPHI_TIME_LIMIT:-300}
threads=${MURPHI_THREADS:+--threads $MURPHI_THREADS}
only=${MURPHI_ONLY:-}
optimize=-O2
failed=0

# variant NAME MODEL EXPECT 'CONSTANT=VALUE ...' [MESSAGE]
# EXPECT is pass for the shipped rules, or fail for a seeded fault that the
# model must catch, with MESSAGE in its error when given. The setting
# -liveness drops the liveness property, whose fixpoint over a large state set
# takes longer than the search itself.
variant() {
  name=$1
  model=$2
  expect=$3
  settings=$4
  message=${5:-}
  case $name in
    "$only"*) ;;
    *) return ;;
  esac
  source="$build/$name.m"
  cp "$here/$model" "$source"
  for setting in $settings; do
    if [ "$setting" = -liveness ]; then
      sed -i '/^liveness/,$d' "$source"
      continue
    fi
    constant=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $constant: " "$source"; then
      echo "FAIL $name: no constant $constant in $model"
      failed=1
      return
    fi
    sed -i "s/^  $constant: .*;/  $constant: $value;/" "$source"
  done

  # shellcheck disable=SC2086
  if ! rumur $threads --deadlock-detection stuck --set-capacity 1000000000 \
      --output "$build/$name.c" "$source" > "$build/$name.gen.log" 2>&1 ||
     ! gcc -std=gnu11 $optimize -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
      > "$build/$name.cc.log" 2>&1; then
    echo "FAIL $name: generation or compilation failed (see $build/$name.*.log)"
    failed=1
    return
  fi

  begin=$(date +%s)
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - begin ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log")
  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: no result within $limit s"
    failed=1
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
      echo "PASS $name: $states states in $seconds s"
    else
      echo "FAIL $name: $(sed -n '/error trace for the error/{n;n;p;}' "$build/$name.log" | sed 's/^[[:space:]]*//' | head -n 1)"
      failed=1
    fi
  else
    caught=$(sed -n '/error trace for the error/{n;n;p;}' "$build/$name.log" | sed 's/^[[:space:]]*//' | head -n 1)
    if [ "$status" -ne 0 ] && ! grep -q "No error found" "$build/$name.log" &&
       { [ -z "$message" ] || printf '%s\n' "$caught" | grep -qF -- "$message"; }; then
      echo "PASS $name: seeded fault caught in $seconds s ($caught)"
    elif [ "$status" -ne 0 ] && [ -n "$message" ]; then
      echo "FAIL $name: caught by another error ($caught)"
      failed=1
    else
      echo "FAIL $name: seeded fault not caught"
      failed=1
    fi
  fi
}

# Message model: at most two reads and one write, or one read and two
# writes, per round (a round ends when everything has drained)
variant msg_host_r2w1 lzf_order_msg.m pass "MAXR=2 MAXW=1"
variant msg_host_r1w2 lzf_order_msg.m pass "MAXR=1 MAXW=2"
variant msg_errors_r2w1 lzf_order_msg.m pass "WAITS=false ERRORS=true MAXR=2 MAXW=1"
variant msg_errors_r1w2 lzf_order_msg.m pass "WAITS=false ERRORS=true MAXR=1 MAXW=2"
variant msg_map_r2w1 lzf_order_msg.m pass "MAP_CHANGES=true MAXR=2 MAXW=1"
variant msg_map_r1w2 lzf_order_msg.m pass "MAP_CHANGES=true WAITS=false MAXR=1 MAXW=2 -liveness"
variant msg_map_errors_r1w1 lzf_order_msg.m pass "MAP_CHANGES=true ERRORS=true MAXR=1 MAXW=1"
variant msg_fault_r1 lzf_order_msg.m fail "FIX_R1=false MAXR=1 MAXW=2"
variant msg_fault_r2 lzf_order_msg.m fail "FIX_R2=false MAXR=1 MAXW=2"
variant msg_fault_hold lzf_order_msg.m fail "FIX_HOLD=false MAP_CHANGES=true MAXR=1 MAXW=2"

# Pipeline model
variant pipe lzf_order_pipe.m pass ""
variant pipe_fault_hit_copy lzf_order_pipe.m fail "FIX_HIT_COPY=false"
variant pipe_fault_done_bubble lzf_order_pipe.m fail "FIX_DONE_BUBBLE=false"
variant pipe_fault_grant_drop lzf_order_pipe.m fail "FIX_GRANT_DROP=false"

# Pause model: write pausing in the read and job path, reads without end
variant pause_host lzf_order_pause.m pass ""
variant pause_host_ids lzf_order_pause.m pass "NID=2 MAXW=1"
variant pause_writes lzf_order_pause.m pass "PAUSE_WRITES=true PAUSE_INIT=2 MAXW=1"
variant pause_errors lzf_order_pause.m pass "ERRORS=true MAXW=1"
variant pause_moves lzf_order_pause.m pass "MOVES=true MAXW=1"
variant pause_rewrites lzf_order_pause.m pass "REWRITES=true MAXW=1"
variant pause_maint_errors lzf_order_pause.m pass "HOST=false MOVES=true REWRITES=true ERRORS=true"
variant pause_fault_count lzf_order_pause.m fail \
  "FIX_COUNT_AT_OR_ABOVE=false PAUSE_WRITES=true PAUSE_INIT=2 MAXW=1" "lends at most PAUSE_READS"
variant pause_fault_own_line_hit lzf_order_pause.m fail \
  "FIX_OWN_LINE_HIT=false" "passed by at most one job command"
variant pause_fault_restore_hold lzf_order_pause.m fail \
  "FIX_RESTORE_HOLD=false HOST=false REWRITES=true" "row that the running job programs"
variant pause_fault_restore_retry lzf_order_pause.m fail \
  "FIX_RETRY_HOLD=false HOST=false REWRITES=true ERRORS=true" "row that the running job programs"
variant pause_fault_program_retry lzf_order_pause.m fail \
  "FIX_PROGRAM_RETRY_HOLD=false ERRORS=true MAXW=1" "row that the running job programs"
variant pause_fault_pair lzf_order_pause.m fail \
  "FIX_PAIR=false MAXW=1" "senses of a verify pair"
variant pause_fault_lend_first lzf_order_pause.m fail \
  "FIX_LEND_FIRST=false MAXW=1" "passed by at most one job command"

# Bank model: two banks, one job holding its bank, reads of both banks
# through the one sense stream, parked reads
variant bank_host lzf_order_bank.m pass "HOST0=true R_WINDOWS=true MAXW=1"
variant bank_host_two_writes lzf_order_bank.m pass "MAXW=2 RERUNS=false"
variant bank_errors lzf_order_bank.m pass "ERRORS=true MAXW=1 RERUNS=false"
variant bank_moves_ids lzf_order_bank.m pass "HOST=false MOVES=true NID=2"
variant bank_moves_errors lzf_order_bank.m pass "HOST=false MOVES=true ERRORS=true"
variant bank_restore_parked lzf_order_bank.m pass \
  "HOST=false REWRITES=true NRSLOT=3 PARK_LIMIT=2 READS0=false"

# These faults are caught within seconds, so a quicker compile saves more
# time than the slower checker loses
optimize=-O1
variant bank_fault_fill_hold lzf_order_bank.m fail \
  "FIX_FILL_SERVE=false MAXW=1" "program's line parked once its fill has merged"
variant bank_fault_park_pick lzf_order_bank.m fail \
  "FIX_PARK_PICK=false HOST=false REWRITES=true NRSLOT=3 PARK_LIMIT=2 READS0=false" \
  "never passed at a pause point"
variant bank_fault_done_decide lzf_order_bank.m fail \
  "FIX_DONE_DECIDE=false HOST=false MOVES=true" "never written to its line"
variant bank_fault_park_sum lzf_order_bank.m fail \
  "FIX_PARK_SUM=false HOST=false MOVES=true" "never written to its line"
variant bank_fault_source_first lzf_order_bank.m fail \
  "FIX_SOURCE_FIRST=false MAXW=1" "source sense is passed by no host read"
optimize=-O2

if [ "$failed" -ne 0 ]; then
  echo "FAIL murphi models"
  exit 1
fi
echo "PASS murphi models"
