#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the two-step table unit testbench
# =============================================================================

set -euo pipefail

# Arguments: build folder, then seeds
BUILD=${1:-build/unit/ts}
shift || true
SEEDS=${*:-1}
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)

mkdir -p "$BUILD"
FILES=(
  "$ROOT/rtl/zt_pkg.sv"
  "$ROOT/rtl/common/zt_ram_plan_pkg.sv"
  "$ROOT/rtl/common/zt_ram_col.sv"
  "$ROOT/rtl/common/zt_ram_sp.sv"
  "$ROOT/rtl/common/zt_sram_macro.sv"
)
while read -r f; do FILES+=("$ROOT/$f"); done < "$ROOT/rtl/sram/sram.f"
FILES+=(
  "$ROOT/rtl/corr/zt_corr_pkg.sv"
  "$ROOT/rtl/corr/zt_corr_rr.sv"
  "$ROOT/rtl/corr/zt_corr_ts.sv"
)

# Style and lint warnings are left to the lint target, which covers the RTL
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user --x-initial unique --x-assign unique \
  -O2 --Mdir "$BUILD/obj" --top-module tb_ts -o tb_ts \
  -CFLAGS -O2 \
  "${FILES[@]}" "$ROOT/dv/unit/ts/tb_ts.sv" "$ROOT/dv/unit/ts/ts_model.c"

cd "$BUILD"
for s in $SEEDS; do
  ./obj/tb_ts +seed="$s" +verilator+seed+"$s" +verilator+rand+reset+2
done
