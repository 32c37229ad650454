#!/usr/bin/env bash
# =============================================================================
# run.sh : run mutant rows against their unit tests
# =============================================================================
# Usage: dv/mutants/run.sh [-t TABLE] [-j JOBS] [-u "UNIT ..."] [ID ...]

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
SELF=$ROOT/dv/mutants/run.sh
TABLE=${MUTANT_TABLE:-$ROOT/dv/mutants/mutants.tsv}
WORK=${MUTANT_BUILD:-$ROOT/build/mutants}
LIMIT=${MUTANT_TIMEOUT:-1200}
JOBS=1
UNITS=""
WAIVER_LIMIT=2
FAILURE='%Error|%Fatal|FAIL|[Ww]atchdog|Assertion failed'

# Every unit testbench stops at its first failing case
export UNIT_FAIL_FAST=${UNIT_FAIL_FAST-1}

row() { awk -F'\t' -v id="$1" '$1 == id' "$TABLE"; }

# Drop the copy and its build once the result is known, keeping the logs,
# because a copy with its build takes some 200 MB. MUTANT_KEEP=1 keeps it.
tidy() {
  [ -n "${MUTANT_KEEP:-}" ] && return 0
  find "$1" -mindepth 1 -maxdepth 1 ! -name result ! -name test.log \
    ! -name proof.log ! -name proof.eqy -exec rm -rf {} +
}

# Fresh copy of the tree, with the make files that run the top-level tests
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  rsync -a --exclude build "$ROOT/Makefile" "$ROOT/rtl" "$ROOT/dv" "$ROOT/tools" "$1/"
}

# Test of one copy: no-build, timeout, killed or passed. A test built is an
# executable in the output folder, or a simulator log in which a testbench has
# started (its TEST line), because the simulator leaves no executable behind.
run_test() {
  local dest=$1 command=$2 status=0
  local out=$dest/out
  mkdir -p "$out"
  ( cd "$dest" && timeout -k 30 "$LIMIT" bash -c "${command//\{out\}/$out}" ) \
    > "$dest/test.log" 2>&1 < /dev/null || status=$?
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "timeout"
  elif ! find "$out" -type f -perm -u+x ! -name '*.so' | grep -q . \
      && ! grep -qs '^TEST ' "$out"/*.log; then
    echo "no-build"
  elif [ "$status" -eq 0 ]; then
    echo "passed"
  elif grep -qE "$FAILURE" "$dest/test.log"; then
    printf 'killed\t%s\n' "$(grep -m1 -E "$FAILURE" "$dest/test.log" | sed 's/^\[[0-9]*\] //' | cut -c1-90)"
  else
    echo "unclear"
  fi
}

# Equivalence proof of a waived row, on the whole unit. Unused bits are
# purged first, because eqy would otherwise compare a dead net by its name.
prove() {
  local dest=$1 unit=$2 top=zt_$2 side tree
  {
    for side in gold gate; do
      tree=$([ "$side" = gold ] && echo "$ROOT" || echo "$dest")
      echo "[$side]"
      echo "read_slang --top $top $tree/rtl/zt_pkg.sv $tree/rtl/common/*.sv" \
        $(sed "s|^|$tree/|" "$tree/rtl/sram/sram.f" "$tree/rtl/$unit/$unit.f")
      printf 'prep -top %s\nmemory_map\nflatten\nsplitnets\nopt_clean -purge\n\n' "$top"
    done
    printf '[strategy simple]\nuse sat\ndepth 10\n\n[strategy deep]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n'
  } > "$dest/proof.eqy"
  ( cd "$dest" && timeout -k 30 "$LIMIT" eqy -f proof.eqy ) > "$dest/proof.log" 2>&1
}

# Unmutated run of one test command
if [ "${1:-}" = "--base" ]; then
  dest=$WORK/base-$(echo "$2" | cksum | cut -d' ' -f1)
  copy_tree "$dest"
  run_test "$dest" "$2" > "$dest/result"
  tidy "$dest"
  exit 0
fi

# One row: copy, mutate, test
if [ "${1:-}" = "--row" ]; then
  IFS=$'\t' read -r id unit file line kind old new test waiver < <(row "$2")
  dest=$WORK/$id
  copy_tree "$dest"
  if ! OLD=$old NEW=$new awk -v n="$line" '
      NR == n {
        match($0, /^[ \t]*/); indent = substr($0, 1, RLENGTH)
        text = substr($0, RLENGTH + 1); sub(/[ \t\r]+$/, "", text)
        if (text != ENVIRON["OLD"]) stale = 1
        $0 = indent ENVIRON["NEW"]
      }
      { print }
      END { exit (stale || NR < n) }' "$ROOT/$file" > "$dest/$file"; then
    echo "stale" > "$dest/result"
    exit 0
  fi
  run_test "$dest" "$test" > "$dest/result"
  # A row marked equivalent must be proved again, any other waiver stands on its reason
  if [ -n "$waiver" ] && [ "$(cut -f1 "$dest/result")" = passed ]; then
    case $waiver in
      Equivalent:*)
        prove "$dest" "$unit" && echo proved > "$dest/result" \
          || printf 'passed\tno equivalence proof, see %s\n' "$dest/proof.log" > "$dest/result" ;;
      *)
        printf 'waived\t%s\n' "$waiver" > "$dest/result" ;;
    esac
  fi
  tidy "$dest"
  exit 0
fi

# Options
while getopts "t:j:u:" option; do
  case $option in
    t) TABLE=$(cd "$(dirname "$OPTARG")" && pwd)/$(basename "$OPTARG") ;;
    j) JOBS=$OPTARG ;;
    u) UNITS=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
[ -f "$TABLE" ] || { echo "mutants: no table $TABLE"; exit 2; }
[ "$JOBS" -ge 1 ] && [ "$JOBS" -le 4 ] || { echo "mutants: jobs must be 1 to 4"; exit 2; }
export MUTANT_TABLE=$TABLE MUTANT_BUILD=$WORK MUTANT_TIMEOUT=$LIMIT

# Rows to run
mapfile -t ids < <(awk -F'\t' -v units=" $UNITS " -v pick=" $* " '
  $1 !~ /^#/ && $1 != "id" && (units == "  " || index(units, " " $2 " ")) && (pick == "  " || index(pick, " " $1 " ")) { print $1 }' "$TABLE")
[ ${#ids[@]} -gt 0 ] || { echo "mutants: no rows selected"; exit 2; }
for unit in $UNITS; do
  awk -F'\t' -v u="$unit" '$1 !~ /^#/ && $2 == u { found = 1 } END { exit !found }' "$TABLE" \
    || { echo "mutants: no rows for unit $unit"; exit 2; }
done
mkdir -p "$WORK"

# Baseline, then the rows
mapfile -t tests < <(for id in "${ids[@]}"; do row "$id" | cut -f8; done | sort -u)
printf '%s\0' "${tests[@]}" | xargs -0 -P "$JOBS" -n 1 "$SELF" --base
printf '%s\n' "${ids[@]}" | xargs -P "$JOBS" -n 1 "$SELF" --row

# Results
declare -A count=()
failed=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ unit file line kind old new test waiver < <(row "$id")
  base_detail=""
  IFS=$'\t' read -r base base_detail < "$WORK/base-$(echo "$test" | cksum | cut -d' ' -f1)/result" \
    2>/dev/null || base=missing
  detail=""
  IFS=$'\t' read -r result detail < "$WORK/$id/result" 2>/dev/null || result=missing
  if [ "$base" != passed ]; then
    result="base-$base"
    detail="unmutated test: $base_detail"
  elif [ "$result" = proved ]; then
    result=waived
  elif [ "$result" = passed ]; then
    result=survived
  fi
  case $result in killed|waived) ;; *) failed=1 ;; esac
  count[$result]=$(( ${count[$result]:-0} + 1 ))
  printf '%-4s %-6s %-8s %-9s %s:%s %s\n' "$id" "$unit" "$kind" "$result" "$file" "$line" "${detail:-}"
done

# Totals and the waiver limit
summary="${#ids[@]} rows"
for result in killed survived waived no-build timeout stale unclear; do
  summary+=", ${count[$result]:-0} $result"
done
for result in "${!count[@]}"; do
  case $result in base-*) summary+=", ${count[$result]} $result" ;; esac
done
echo "mutants: $summary"
# Rows proved equivalent are not waivers
waivers=$(awk -F'\t' '$1 !~ /^#/ && $1 != "id" && $9 != "" && $9 !~ /^Equivalent:/' "$TABLE" | wc -l)
if [ "$waivers" -gt "$WAIVER_LIMIT" ]; then
  echo "mutants: $waivers waived rows in the table, at most $WAIVER_LIMIT allowed"
  failed=1
fi
exit $failed
