#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the buffer unit testbench
# =============================================================================
# Usage: dv/unit/qm/run.sh [BUILD_DIR] [SEED ...]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${1:-$ROOT/build/unit/qm}
[ $# -gt 0 ] && shift
SEEDS=${*:-1}
TESTS=${QM_TESTS:-"unicast multicast lockstep broadcast burst65 host_b2b errors host_long full reserve reserve_raise reserve_all sof_storm limit reset runt_late runt_close pop_close bank_lag"}

mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
cd "$ROOT"
verilator --binary ${UNIT_VFLAGS:-} --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_qm \
  -Mdir "$OUT/obj" -o tb_qm -f dv/unit/qm/tb_qm.f > "$OUT/build.log" 2>&1 \
  || { tail -n 40 "$OUT/build.log"; exit 1; }

status=0
for seed in $SEEDS; do
  for test in $TESTS; do
    log="$OUT/${test}_$seed.log"
    "$OUT/obj/tb_qm" +test="$test" +seed="$seed" +verilator+seed+"$seed" > "$log" 2>&1 || true
    if grep -q "^tb_qm: PASS" "$log"; then
      echo "PASS qm $test seed $seed"
    else
      echo "FAIL qm $test seed $seed"
      tail -n 20 "$log"
      status=1
      [ -z "${UNIT_FAIL_FAST:-}" ] || exit 1
    fi
  done
done
exit $status
