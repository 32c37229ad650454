#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the two-step table unit testbench
# =============================================================================
# Usage: dv/unit/ts/run.sh [BUILD_DIR] [SEED ...]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${1:-$ROOT/build/unit/ts}
[ $# -gt 0 ] && shift
SEEDS=${*:-1}

mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
cd "$ROOT"

# Style and lint warnings are left to the lint target, which covers the RTL
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user --x-initial unique --x-assign unique \
  -O2 --Mdir "$BUILD/obj" --top-module tb_ts -o tb_ts \
  -CFLAGS -O2 ${UNIT_VFLAGS:-} \
  rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/sram/sram.f \
  rtl/corr/zt_corr_pkg.sv rtl/corr/zt_corr_rr.sv rtl/corr/zt_corr_ts.sv \
  dv/unit/ts/tb_ts.sv dv/unit/ts/ts_model.c

cd "$BUILD"
for s in $SEEDS; do
  ./obj/tb_ts +seed="$s" +verilator+seed+"$s" +verilator+rand+reset+2
done
