#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the forwarding table unit testbench
# =============================================================================

set -euo pipefail

# Arguments: seed, then build folder (relative to the current one)
SEED=${1:-1}
BUILD=${2:-build/tb_fdb}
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
while read -r f; do FILES+=("$ROOT/$f"); done < "$ROOT/rtl/fdb/fdb.f"

# Style and lint warnings are left to the lint target, which covers the RTL
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user --x-initial unique --x-assign unique \
  -O2 --Mdir "$BUILD/obj" --top-module tb_fdb -o tb_fdb \
  -CFLAGS -O2 -LDFLAGS -lz \
  "${FILES[@]}" "$ROOT/dv/unit/fdb/tb_fdb.sv" "$ROOT/dv/unit/fdb/zt_fdb_ref.c"

cd "$BUILD"
./obj/tb_fdb +verilator+seed+"$SEED" +verilator+rand+reset+2
