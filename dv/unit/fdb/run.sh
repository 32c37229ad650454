#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the forwarding table unit testbench
# =============================================================================
# Usage: dv/unit/fdb/run.sh [BUILD_DIR] [SEED ...]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${1:-$ROOT/build/unit/fdb}
[ $# -gt 0 ] && shift
SEEDS=${*:-1}

mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
cd "$ROOT"

# Style and lint warnings are left to the lint target, which covers the RTL
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user --x-initial unique --x-assign unique \
  -O2 --Mdir "$BUILD/obj" --top-module tb_fdb -o tb_fdb \
  -CFLAGS -O2 -LDFLAGS -lz ${UNIT_VFLAGS:-} \
  rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/sram/sram.f -f rtl/fdb/fdb.f \
  dv/unit/fdb/tb_fdb.sv dv/unit/fdb/zt_fdb_ref.c

cd "$BUILD"
for seed in $SEEDS; do
  ./obj/tb_fdb +verilator+seed+"$seed" +verilator+rand+reset+2
done
