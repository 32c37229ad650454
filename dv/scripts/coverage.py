#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the RTL from an lcov file
# =============================================================================
"""Sum line and branch coverage of the files under rtl/ per unit and in total.

Exits 1 when the file is missing or holds no RTL record, or when a total is
below the target and the measure is not listed as a known miss.
"""

import argparse
import collections
import pathlib
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info", type=pathlib.Path)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--known-miss", default="", help="measures allowed below target: line, branch")
    args = parser.parse_args()

    if not args.info.is_file():
        sys.exit(f"coverage: no file {args.info}")

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    name = None
    for text in args.info.read_text().splitlines():
        if text.startswith("SF:"):
            path = text[3:]
            name = path.split("rtl/", 1)[1].split("/")[0] if "rtl/" in path else None
            if name and name.endswith(".sv"):
                name = "top"
        elif name is None:
            continue
        elif text.startswith("DA:"):
            hits = int(text.split(",")[1])
            units[name][0] += 1
            units[name][1] += hits > 0
        elif text.startswith("BRDA:"):
            taken = text.split(",")[3]
            units[name][2] += 1
            units[name][3] += taken not in ("-", "0")

    if not units:
        sys.exit("coverage: no RTL record in the file")

    total = [sum(unit[i] for unit in units.values()) for i in range(4)]
    print(f"{'Unit':<8} {'Lines':>14} {'Branches':>16}")
    for unit, (lines, lines_hit, branches, branches_hit) in sorted(units.items()) + [("total", total)]:
        line_pct = 100.0 * lines_hit / lines if lines else 100.0
        branch_pct = 100.0 * branches_hit / branches if branches else 100.0
        print(f"{unit:<8} {lines_hit:>6}/{lines:<6} {line_pct:5.1f}%  {branches_hit:>6}/{branches:<6} {branch_pct:5.1f}%")

    failed = False
    known = set(args.known_miss.split())
    for measure, hit, count in (("line", total[1], total[0]), ("branch", total[3], total[2])):
        percent = 100.0 * hit / count if count else 0.0
        print(f"MEASURE coverage_{measure}_pct {percent:.1f}")
        if percent < args.target:
            if measure in known:
                print(f"coverage: {measure} coverage {percent:.1f}% is below {args.target:.0f}%, a listed known miss")
            else:
                print(f"coverage: {measure} coverage {percent:.1f}% is below {args.target:.0f}%")
                failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
