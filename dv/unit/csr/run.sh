#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the register block unit testbench
# =============================================================================
# Usage: dv/unit/csr/run.sh [BUILD_DIR] [SEED ...]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${1:-$ROOT/build/unit/csr}
[ $# -gt 0 ] && shift
SEEDS=${*:-1}

mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
cd "$ROOT"

verilator --binary ${UNIT_VFLAGS:-} --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --x-initial unique --x-assign unique \
  -O2 --Mdir "$BUILD/obj" --top-module tb_zt_csr -o tb_zt_csr \
  -f dv/unit/csr/tb.f > "$BUILD/build.log" 2>&1 || { tail -40 "$BUILD/build.log"; exit 1; }

cd "$BUILD"
for seed in $SEEDS; do
  ./obj/tb_zt_csr +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    > "run_$seed.log" 2>&1 || true
  tail -n 20 "run_$seed.log"
  grep -q '^PASS' "run_$seed.log"
done
