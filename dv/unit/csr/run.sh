#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the register block unit testbench
# =============================================================================
# Usage: dv/unit/csr/run.sh [SEED] [BUILD_DIR]   (from the repository root)

set -euo pipefail

SEED=${1:-1}
BUILD=${2:-build/tb_csr}
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)

mkdir -p "$BUILD"
cd "$ROOT"

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --x-initial unique --x-assign unique \
  -O2 --Mdir "$BUILD/obj" --top-module tb_zt_csr -o tb_zt_csr \
  -f dv/unit/csr/tb.f > "$BUILD/build.log" 2>&1 || { tail -40 "$BUILD/build.log"; exit 1; }

cd "$BUILD"
./obj/tb_zt_csr +seed="$SEED" +verilator+seed+"$SEED" +verilator+rand+reset+2 > run.log 2>&1 || true
tail -n 20 run.log
grep -q '^PASS' run.log
