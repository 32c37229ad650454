#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the peer-delay unit testbench
# =============================================================================
# Usage: dv/unit/pdly/run.sh [BUILD_DIR] [SEED ...]   (PDLY_PHASE picks one phase)

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${1:-$ROOT/build/unit/pdly}
[ $# -gt 0 ] && shift
SEEDS=${*:-1}
PHASE=${PDLY_PHASE:-all}

mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
cd "$ROOT"

verilator --binary ${UNIT_VFLAGS:-} --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-toggle --x-initial unique --x-assign unique \
  -O2 --Mdir "$BUILD/obj" --top-module tb_pdly -o tb_pdly \
  -Idv/unit/pdly rtl/zt_pkg.sv -f rtl/pdly/pdly.f dv/unit/pdly/tb_pdly.sv \
  > "$BUILD/build.log" 2>&1 || { tail -40 "$BUILD/build.log"; exit 1; }

cd "$BUILD"
for seed in $SEEDS; do
  ./obj/tb_pdly +seed="$seed" +phase="$PHASE" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > run_"$seed".log 2>&1 || true
  tail -n 20 run_"$seed".log
  grep -q '^PASS' run_"$seed".log
done
