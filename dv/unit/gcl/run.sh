#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the gate engine unit testbench
# =============================================================================
# Usage: dv/unit/gcl/run.sh [BUILD_DIR] [SEED ...]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${1:-$ROOT/build/unit/gcl}
[ $# -gt 0 ] && shift
SEEDS=${*:-1}
TESTS=${GCL_TESTS:-"open basic short tiny past late ext tod tod_pending requests cbs cbs_short cbs_equal cbs_late local local_defer reset held held_refused cycle_short"}

mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
cd "$ROOT"
verilator --binary ${UNIT_VFLAGS:-} --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_gcl \
  -O2 -Mdir "$OUT/obj" -o tb_gcl -f dv/unit/gcl/tb_gcl.f > "$OUT/build.log" 2>&1 \
  || { tail -n 40 "$OUT/build.log"; exit 1; }

status=0
for seed in $SEEDS; do
  for test in $TESTS; do
    log="$OUT/${test}_$seed.log"
    "$OUT/obj/tb_gcl" +test="$test" +seed="$seed" +verilator+seed+"$seed" > "$log" 2>&1 || true
    if grep -q "^tb_gcl: PASS" "$log"; then
      echo "PASS gcl $test seed $seed"
    else
      echo "FAIL gcl $test seed $seed"
      tail -n 20 "$log"
      status=1
      [ -z "${UNIT_FAIL_FAST:-}" ] || exit 1
    fi
  done
done
exit $status
