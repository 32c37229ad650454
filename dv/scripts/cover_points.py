#!/usr/bin/env python3
# =============================================================================
# cover_points.py : counts of the testbench cover points
# =============================================================================
"""Verilator writes one covergroup bin a line, with t covergroup and h holding
the group, the coverpoint or cross and the bin. A group declared in a class is
named __vlAnonCG_<group>, and the prefix is dropped here.
"""

import argparse
import collections
import pathlib
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
SOURCE = "dv/tb/zt_tb_cover.sv"


def fail(message):
    print(f"cover points: {message}")
    sys.exit(1)


def read_bins(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        fail(f"{path}: not a Verilator coverage file")
    bins = collections.OrderedDict()
    for number, text in enumerate(lines[1:], start=2):
        match = POINT.match(text)
        if not match:
            fail(f"{path}:{number}: unparsed line: {text[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, sep, value = item.partition("\x02")
            if not sep:
                fail(f"{path}:{number}: unparsed field: {item[:80]}")
            fields[key] = value
        if fields.get("t") != "covergroup" or fields.get("f") != SOURCE:
            continue
        if "h" not in fields:
            fail(f"{path}:{number}: covergroup bin without a name")
        name = fields["h"].removeprefix("__vlAnonCG_")
        bins[name] = bins.get(name, 0) + int(match.group(2))
    return bins


# Known misses: point name, then its reason, tab-separated
def read_known(path):
    known = {}
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 2 or not fields[1].strip():
            fail(f"{path}:{number}: want point name and reason, tab-separated")
        known[fields[0].strip()] = fields[1].strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", type=pathlib.Path, help="merged coverage.dat")
    parser.add_argument("--known-miss", type=pathlib.Path, required=True)
    parser.add_argument("--tests", type=pathlib.Path, nargs="*", default=[],
                        help="data files of single tests, to name the tests that hit each point")
    args = parser.parse_args()

    if not args.data.is_file():
        fail(f"no file {args.data}")
    if not args.known_miss.is_file():
        fail(f"no file {args.known_miss}")
    bins = read_bins(args.data)
    known = read_known(args.known_miss)
    if not bins:
        fail(f"no cover point of {SOURCE} in {args.data}")
    for name in known:
        if name not in bins:
            fail(f"known miss {name} names no cover point")

    hit_by = collections.defaultdict(list)
    for path in args.tests:
        for name, count in read_bins(path).items():
            if count:
                hit_by[name].append(path.stem)

    width = max(len(name) for name in bins)
    missed = []
    for name, count in bins.items():
        if count:
            note = "  (known miss, now hit)" if name in known else ""
        elif name in known:
            note = f"  known miss: {known[name]}"
        else:
            note = "  MISSED"
            missed.append(name)
        tests = " ".join(sorted(hit_by[name])) if args.tests else ""
        print(f"COVER {name:<{width}} {count:>9}{note}" + (f"  [{tests}]" if tests else ""))

    hit = sum(1 for count in bins.values() if count)
    print(f"MEASURE cover_points_hit {hit} of {len(bins)}, {len(known)} known misses")
    if missed:
        print(f"cover points: {len(missed)} points never hit and not listed as known misses")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
