#!/usr/bin/env bash
# Build and run one unit testbench under Verilator with coverage: run_unit.sh <unit> <seed>
# The build is redone when a source is newer. VERILATOR_JOBS sets the compile jobs.
# VERILATOR_FLAGS adds options and gets a build of its own.
set -u

unit=${1:?usage: run_unit.sh <unit> <seed>}
seed=${2:?usage: run_unit.sh <unit> <seed>}

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
case $build in /*) ;; *) build=$root/$build ;; esac
out=$build/unit/verilator/$unit
flags=${VERILATOR_FLAGS:-}
obj=$out/obj
[ -n "$flags" ] && obj=$out/obj$(echo "cover $flags" | cksum | cut -d' ' -f1)
jobs=${VERILATOR_JOBS:-1}
# A unit named <unit>_banks is the testbench of <unit> with two banks, from its own file list
top=tb_${unit%_banks}
cd "$root"

# The codec testbench links its C model beside its file list, as in the Makefile
extra=""
[ "$unit" = codec ] && extra="dv/model/lzf_codec.c dv/model/lzf_codec_dpi.c"

# The sequencer testbench is flattened into one C++ file of tens of megabytes, which the compiler
# takes over an hour to optimize on one job, and minutes without optimization
opt=-O1
[ "$unit" = pv ] && opt=-O0

mkdir -p "$obj"
sources=$(grep -h -v '^[+-]' "dv/tb/$unit.f" "dv/tb/${unit%_banks}.f"; echo $extra dv/model/*.h dv/cov/coverage.vlt)
stale=1
if [ -x "$obj/V$top" ]; then
  stale=0
  for f in $sources; do [ "$f" -nt "$obj/V$top" ] && stale=1 && break; done
fi
if [ $stale -eq 1 ]; then
  build_start=$SECONDS
  rm -f "$obj/V$top"
  verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
    --coverage-line --coverage-user dv/cov/coverage.vlt --top-module "$top" -Mdir "$obj" \
    -CFLAGS "-I$root/dv/model" $flags -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=$opt" \
    -f "dv/tb/$unit.f" $extra > "$out/build.log" 2>&1 || {
    tail -n 30 "$out/build.log"
    echo "FAIL: unit $unit seed $seed (build)"
    exit 1
  }
  echo "build seconds: $((SECONDS - build_start))" >> "$out/build.log"
fi

status=0
rm -f "$out/coverage.dat"
(cd "$out" && "$obj/V$top" +seed="$seed" +verilator+seed+"$seed" +verilator+error+limit+100 \
  +verilator+coverage+file+"$out/coverage.dat" ${PLUSARGS:-}) > "$out/run.log" 2>&1 || status=$?
tail -n 15 "$out/run.log"
# A failed assertion of a checker is printed as an error line and the run goes on
if [ $status -eq 0 ] && grep -q -E '^(\[[0-9]+\] )?%Error' "$out/run.log"; then
  grep -m 5 -E '^(\[[0-9]+\] )?%Error' "$out/run.log"
  status=1
fi
if [ $status -eq 0 ] && grep -q "^PASS" "$out/run.log"; then
  exit 0
fi
echo "FAIL: unit $unit seed $seed (exit $status, log $out/run.log)"
exit 1
