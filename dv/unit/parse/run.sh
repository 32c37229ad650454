#!/bin/sh
# =============================================================================
# run.sh : parser unit testbench in Verilator
# =============================================================================
# Usage: dv/unit/parse/run.sh [build folder] [seed ...]
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/parse/unit}
[ $# -gt 0 ] && shift
seeds=${*:-1 2 3 4}
mkdir -p "$out"
verilator --binary ${UNIT_VFLAGS:-} --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --top-module tb_parse -Mdir "$out/obj" -o tb_parse \
  "$root/rtl/zt_pkg.sv" \
  $(sed "s|^|$root/|" "$root/rtl/parse/parse.f") \
  "$root/rtl/fdb/zt_fdb_rr.sv" "$root/rtl/fdb/zt_fdb_arb.sv" \
  "$root/dv/unit/parse/tb_parse.sv" > "$out/build.log" 2>&1 || { tail -n 40 "$out/build.log"; exit 1; }
status=0
for seed in $seeds; do
  "$out/obj/tb_parse" +verilator+seed+"$seed" +verilator+coverage+file+"$out/coverage_$seed.dat" \
    > "$out/run_$seed.log" 2>&1 || true
  echo "seed $seed: $(grep -E '^decisions' "$out/run_$seed.log")"
  grep -q '^PASS' "$out/run_$seed.log" || { tail -n 30 "$out/run_$seed.log"; status=1; [ -z "${UNIT_FAIL_FAST:-}" ] || exit 1; }
done
exit $status
