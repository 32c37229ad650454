#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the stream filter unit testbench
# =============================================================================
# Usage: dv/unit/psf/run.sh [BUILD_DIR] [SEED ...]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${1:-$ROOT/build/unit/psf}
[ $# -gt 0 ] && shift
SEEDS=${*:-1}
TESTS=${PSF_TESTS:-"filters meters line_rate regs sched reset idle ended runts sg_admin sg_short sdu_count sg_cover sg_ro sg_phase alternate churn runt_churn runt_late host_lookup dec_hold dec_offer runt_least"}

mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
cd "$ROOT"
verilator --binary ${UNIT_VFLAGS:-} --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_psf \
  --timescale 1ns/1ps \
  --coverage-line --coverage-user --x-initial unique --x-assign unique -j 2 \
  -Idv/unit/psf -Mdir "$OUT/obj" -o tb_psf \
  rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/sram/sram.f -f rtl/psf/psf.f \
  dv/unit/psf/tb_psf.sv > "$OUT/build.log" 2>&1 \
  || { tail -n 40 "$OUT/build.log"; exit 1; }

status=0
cd "$OUT"
for seed in $SEEDS; do
  for test in $TESTS; do
    log="$OUT/${test}_$seed.log"
    "$OUT/obj/tb_psf" +test="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$OUT/coverage_${test}_$seed.dat" \
      > "$log" 2>&1 || true
    if grep -q "^tb_psf: PASS" "$log"; then
      echo "PASS psf $test seed $seed"
    else
      echo "FAIL psf $test seed $seed"
      tail -n 20 "$log"
      status=1
      [ -z "${UNIT_FAIL_FAST:-}" ] || exit 1
    fi
  done
done
exit $status
