#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the servo unit testbench
# =============================================================================
# Usage: dv/unit/servo/run.sh [BUILD_DIR] [ci|release]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${1:-$ROOT/build/unit/servo}
SET=${2:-ci}

mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
cd "$ROOT"

verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line -O2 -CFLAGS -O2 ${UNIT_VFLAGS:-} --Mdir "$BUILD/obj" --top-module tb_servo \
  -o tb_servo rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/tod/tod.f -f rtl/servo/servo.f \
  dv/unit/servo/tb_servo.sv dv/unit/servo/servo_model.c > "$BUILD/build.log" 2>&1 \
  || { tail -40 "$BUILD/build.log"; exit 1; }

cd "$BUILD"
status=0
while read -r name args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  ./obj/tb_servo +test="${name%%.*}" $args +verilator+seed+1 > "$name.log" 2>&1 || true
  if grep -q '^PASS' "$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name"
    tail -n 15 "$name.log"
    status=1
    [ -z "${UNIT_FAIL_FAST:-}" ] || exit 1
  fi
  mv coverage.dat "cov_$name.dat" 2>/dev/null || true
done < "$ROOT/dv/unit/servo/$SET.list"
exit $status
