#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the stream filter unit testbench
# =============================================================================
# Usage: dv/unit/psf/run.sh [build folder] [seed ...]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${1:-$ROOT/build/psf/unit}
[ $# -gt 0 ] && shift
SEEDS=${*:-1}
TESTS=${PSF_TESTS:-"filters meters line_rate regs sched reset idle ended"}

FILES=(
  "$ROOT/rtl/zt_pkg.sv"
  "$ROOT/rtl/common/zt_ram_plan_pkg.sv"
  "$ROOT/rtl/common/zt_ram_col.sv"
  "$ROOT/rtl/common/zt_ram_sp.sv"
  "$ROOT/rtl/common/zt_sram_macro.sv"
)
while read -r f; do FILES+=("$ROOT/$f"); done < "$ROOT/rtl/sram/sram.f"
while read -r f; do FILES+=("$ROOT/$f"); done < "$ROOT/rtl/psf/psf.f"

mkdir -p "$OUT"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_psf \
  --timescale 1ns/1ps \
  --coverage-line --coverage-user --x-initial unique --x-assign unique -j 2 \
  -I"$ROOT/dv/unit/psf" -Mdir "$OUT/obj" -o tb_psf \
  "${FILES[@]}" "$ROOT/dv/unit/psf/tb_psf.sv" > "$OUT/build.log" 2>&1 \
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
    fi
  done
done
exit $status
