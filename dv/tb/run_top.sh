#!/usr/bin/env bash
# Build and run one top-level test: run_top.sh <test> <seed> [sim|verilator]
# PLUSARGS adds run-time options, for example PLUSARGS=+OPS=2000
# BANKS=2 builds the controllers with two banks, in build folders of their own
set -u

test_name=${1:?usage: run_top.sh <test> <seed> [sim|verilator]}
seed=${2:?usage: run_top.sh <test> <seed> [sim|verilator]}
engine=${3:-sim}

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
case $build in /*) ;; *) build=$root/$build ;; esac
banks=${BANKS:-1}
case $banks in
  1) top_dir=$build/top; banks_list="" ;;
  2) top_dir=$build/top_banks; banks_list="-f dv/tb/banks2.f" ;;
  *) echo "FAIL: $test_name seed $seed (BANKS=$banks, expected 1 or 2)"; exit 1 ;;
esac
out=$top_dir/$engine/$test_name.$seed
mkdir -p "$out"
cd "$root"

# Every C model file except the stand-alone tests of the models
c_sources=$(cd "$root" && ls dv/model/*.c | grep -v -E '/(test_[^/]*|[^/]*_test)\.c$' | tr '\n' ' ')

# Design and checker lists: the shipped ones when present, else every file
# with the packages first
rtl_list=rtl/lzf_pcmc.f
if [ ! -f "$rtl_list" ]; then
  rtl_list=$out/rtl.f
  { echo rtl/lzf_pkg.sv; ls rtl/*_pkg.sv | grep -v '^rtl/lzf_pkg.sv$'
    ls rtl/*.sv | grep -v '_pkg.sv$'; } > "$rtl_list"
fi
chk_list=dv/chk/checkers.f
if [ ! -f "$chk_list" ]; then
  chk_list=$out/checkers.f
  { ls dv/chk/*_pkg.sv; ls dv/chk/*_chk.sv; ls dv/chk/*bind*.sv; } > "$chk_list"
fi

# Simulator command and its random-start option come from the tool include
tool_var() {
  make -s --no-print-directory -f tools/tools.mk -f - print <<MAKE
print:
	@echo \$(call $1,${2:-})
MAKE
}

status=0
if [ "$engine" = verilator ]; then
  # One build serves every test and the coverage: line and branch points of the design and the
  # cover points of dv/chk/cover.f, written to coverage.dat beside the log. It is redone when a
  # source is newer. VERILATOR_FLAGS adds options and gets a build of its own.
  # VERILATOR_JOBS sets the compile jobs; VERILATOR_BUILD_ONLY=1 stops after the build.
  flags=${VERILATOR_FLAGS:-}
  jobs=${VERILATOR_JOBS:-2}
  obj=$top_dir/verilator/obj$(echo "cover $flags" | cksum | cut -d' ' -f1)
  sources=$(cat "$rtl_list" "$chk_list" dv/chk/cover.f | grep -v '^[+-]'; grep -v '^[+-]' dv/tb/top.f
    echo dv/tb/*.svh dv/tb/*.f dv/tb/run_top.sh dv/cov/coverage.vlt dv/chk/cover.f $c_sources dv/model/*.h)
  mkdir -p "$obj"
  exec 9> "$obj.lock"
  flock 9
  stale=1
  if [ -x "$obj/Vtb_top" ]; then
    stale=0
    for f in $sources; do [ "$f" -nt "$obj/Vtb_top" ] && stale=1 && break; done
  fi
  if [ $stale -eq 1 ]; then
    build_start=$SECONDS
    rm -f "$obj/Vtb_top"
    # The C++ is compiled at -O1, which keeps the build to minutes and runs the tests about as
    # fast as -O2. The compiler takes one group of files per job.
    verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
      --coverage-line --coverage-user dv/cov/coverage.vlt \
      --top-module tb_top -Mdir "$obj" -CFLAGS "-I$root/dv/model" $flags \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      -f "$rtl_list" -f "$chk_list" -f dv/chk/cover.f $banks_list -f dv/tb/top.f $c_sources > "$obj/build.log" 2>&1 || {
      cp "$obj/build.log" "$out/build.log"
      tail -n 30 "$obj/build.log"
      echo "FAIL: $test_name seed $seed (build)"
      exit 1
    }
    echo "build seconds: $((SECONDS - build_start))" >> "$obj/build.log"
  fi
  flock -u 9
  if [ "${VERILATOR_BUILD_ONLY:-0}" = 1 ]; then
    [ $stale -eq 1 ] && grep -h "^build seconds" "$obj/build.log" || echo "build up to date"
    exit 0
  fi
  reset_mode=0
  [ "$test_name" = random_init ] && reset_mode=2
  rm -f "$out/coverage.dat"
  (cd "$out" && "$obj/Vtb_top" +TEST="$test_name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+$reset_mode +verilator+error+limit+100 +OUT="$out" \
    +verilator+coverage+file+"$out/coverage.dat" ${PLUSARGS:-}) > "$out/run.log" 2>&1 || status=$?
else
  sim=${SIM:-$(tool_var SIM)}
  seed_opt=$(tool_var SIM_SEED_OPT)
  top_opt=$(tool_var SIM_TOP_OPT)
  random_opt=""
  [ "$test_name" = random_init ] && random_opt=$(tool_var SIM_RANDOM_INIT_OPT "$seed")
  $sim -f "$rtl_list" -f "$chk_list" $banks_list -f dv/tb/top.f $c_sources --c-include dv/model \
    $top_opt tb_top $seed_opt "$seed" $random_opt +TEST="$test_name" +SEED="$seed" +OUT="$out" ${PLUSARGS:-} \
    > "$out/run.log" 2>&1 || status=$?
fi

tail -n 25 "$out/run.log"

# Verilator runs go on past a failed assertion of a checker, which it prints as an error line
if [ $status -eq 0 ] && [ "$engine" = verilator ] && grep -q -E '^(\[[0-9]+\] )?%Error' "$out/run.log"; then
  grep -m 5 -E '^(\[[0-9]+\] )?%Error' "$out/run.log"
  status=1
fi

# The error-rate counts are judged against binomial predictions, with SciPy
# from the venv that the Makefile builds from dv/py/requirements.txt
if [ $status -eq 0 ] && { [ "$test_name" = error_rate ] || [ "$test_name" = banks_error_rate ]; }; then
  python=${CHECK_PYTHON:-$build/venv/bin/python}
  if [ -x "$python" ]; then
    "$python" dv/py/check_error_rate.py "$out/error_rate.txt" 2>&1 | tee "$out/check.log"
    [ "${PIPESTATUS[0]}" -eq 0 ] || status=1
  else
    echo "no Python with SciPy at $python (make test-py builds it, CHECK_PYTHON names another)" \
      | tee "$out/check.log"
    status=1
  fi
fi

if [ $status -eq 0 ] && grep -q "^PASS: $test_name" "$out/run.log"; then
  exit 0
fi
echo "FAIL: $test_name seed $seed (exit $status, log $out/run.log)"
exit 1
