#!/bin/sh
# Builds and runs the MAC unit testbench with Verilator.
# Usage: dv/unit/mac/run.sh [BUILD_DIR] [PLUSARG ...]
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/unit/mac}
[ $# -gt 0 ] && shift
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"
verilator --binary ${UNIT_VFLAGS:-} --timing --assert --timescale 1ns/1fs -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb -Mdir "$out" -o vtb \
  rtl/zt_pkg.sv -f rtl/common/common.f -f rtl/mac/mac.f \
  dv/unit/mac/tb_zt_mac.sv > "$out/build.log"
for phase in 5.3 11.9; do
  "$out/vtb" +phase=$phase "$@" > "$out/run_$phase.log" 2>&1 || true
  tail -n 30 "$out/run_$phase.log"
  grep -q '^PASS' "$out/run_$phase.log"
done
