#!/usr/bin/env bash
# One top-level test on the synthesized netlist: netlist_test.sh <test> <seed>
# The make target sets SIM, NETLIST, CELL_MODELS, OUT, RANDOM_INIT_OPT and SIM_FAIL_PATTERN, and
# CONFIG_LISTS with the file lists of a configuration other than the default (dv/tb/banks2.f).
set -u

test_name=${1:?usage: netlist_test.sh <test> <seed>}
seed=${2:?usage: netlist_test.sh <test> <seed>}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

if [ ! -f "${NETLIST:?}" ]; then
  echo "FAIL netlist $test_name seed $seed (no netlist at $NETLIST)"
  exit 1
fi
mkdir -p "${OUT:?}"

# The same C models as the RTL run, without their own unit tests
c_sources=$(ls dv/model/*.c | grep -v -E '/(test_[^/]*|[^/]*_test)\.c$' | tr '\n' ' ')

# The netlist starts from x in four states; random_init draws two-state values in its place
start_opt=""
[ "$test_name" = random_init ] && start_opt=${RANDOM_INIT_OPT:?}

# No specify blocks, so the cells have zero delay and no timing checks. The file list brings only
# the packages that the testbench imports and the port checker, so no checker of a unit is bound.
started=$(date +%s)
status=0
${SIM:?} -nospecify ${CONFIG_LISTS:-} -f dv/tb/netlist.f \
  -v "${CELL_MODELS:?}/sg13g2_udp.v" -v "$CELL_MODELS/sg13g2_stdcell.v" "$NETLIST" \
  -f dv/tb/top.f $c_sources --c-include dv/model --top tb_top --seed "$seed" $start_opt \
  +TEST="$test_name" +SEED="$seed" +OUT="$OUT" +NETLIST > "$OUT/run.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - started ))

tail -n 3 "$OUT/run.log"
if [ -n "${SIM_FAIL_PATTERN:-}" ] && grep -q -E "$SIM_FAIL_PATTERN" "$OUT/run.log"; then
  grep -E "$SIM_FAIL_PATTERN" "$OUT/run.log" | head -n 5
  status=1
fi
if [ $status -eq 0 ] && grep -q "^PASS: $test_name seed $seed" "$OUT/run.log"; then
  echo "PASS netlist $test_name seed $seed ($seconds s)"
  exit 0
fi
echo "FAIL netlist $test_name seed $seed (exit $status, $seconds s, log $OUT/run.log)"
exit 1
