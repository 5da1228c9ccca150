#!/bin/sh
# Generate, compile and run the ordering models; fails on any error or deadlock.
# Usage: dv/murphi/run.sh [build folder]   (default build/murphi)
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/murphi}
mkdir -p "$build"
build=$(cd "$build" && pwd)
limit=${MURPHI_TIME_LIMIT:-300}
failed=0

# variant NAME MODEL EXPECT 'CONSTANT=VALUE ...'
# EXPECT is pass for the shipped rules, or fail for a seeded fault that the
# model must catch. The setting -liveness drops the liveness property, whose
# fixpoint over a large state set takes longer than the search itself.
variant() {
  name=$1
  model=$2
  expect=$3
  settings=$4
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

  if ! rumur --deadlock-detection stuck --set-capacity 1000000000 \
      --output "$build/$name.c" "$source" > "$build/$name.gen.log" 2>&1 ||
     ! gcc -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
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
    if [ "$status" -ne 0 ] && ! grep -q "No error found" "$build/$name.log"; then
      echo "PASS $name: seeded fault caught in $seconds s ($(sed -n '/error trace for the error/{n;n;p;}' "$build/$name.log" | sed 's/^[[:space:]]*//' | head -n 1))"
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

if [ "$failed" -ne 0 ]; then
  echo "FAIL murphi models"
  exit 1
fi
echo "PASS murphi models"
