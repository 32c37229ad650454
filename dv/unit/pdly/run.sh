#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the peer-delay unit testbench
# =============================================================================
# Usage: dv/unit/pdly/run.sh [SEED] [BUILD_DIR] [PHASE]   (from any folder)

set -euo pipefail

SEED=${1:-1}
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${2:-$ROOT/build/unit/pdly}
PHASE=${3:-all}

mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
cd "$ROOT"

verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-toggle --x-initial unique --x-assign unique \
  -O2 --Mdir "$BUILD/obj" --top-module tb_pdly -o tb_pdly \
  -Idv/unit/pdly rtl/zt_pkg.sv $(cat rtl/pdly/pdly.f) dv/unit/pdly/tb_pdly.sv \
  > "$BUILD/build.log" 2>&1 || { tail -40 "$BUILD/build.log"; exit 1; }

cd "$BUILD"
./obj/tb_pdly +seed="$SEED" +phase="$PHASE" +verilator+seed+"$SEED" \
  +verilator+rand+reset+2 > run_"$SEED".log 2>&1 || true
tail -n 20 run_"$SEED".log
grep -q '^PASS' run_"$SEED".log
