#!/bin/sh
# Builds and runs the MAC unit testbench with Verilator.
# Usage: dv/unit/mac/run.sh [build folder] [extra plusargs]
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/mac/sim}
[ $# -gt 0 ] && shift
mkdir -p "$out"
verilator --binary --timing --assert --timescale 1ns/1fs -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb -Mdir "$out" -o vtb \
  "$root/rtl/zt_pkg.sv" \
  "$root/rtl/common/zt_sync.sv" \
  "$root/rtl/common/zt_rst_sync.sv" \
  "$root/rtl/common/zt_sync_stamp.sv" \
  "$root/rtl/common/zt_cdc_fifo.sv" \
  $(sed "s|^|$root/|" "$root/rtl/mac/mac.f") \
  "$root/dv/unit/mac/tb_zt_mac.sv" > "$out/build.log"
for phase in 5.3 11.9; do
  "$out/vtb" +phase=$phase "$@" > "$out/run_$phase.log" 2>&1 || true
  tail -n 30 "$out/run_$phase.log"
  grep -q '^PASS' "$out/run_$phase.log"
done
