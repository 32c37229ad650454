#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the RTL by unit
# =============================================================================
"""A source line counts as hit when any line point whose range holds it was hit
in any instance. A branch is one Verilator branch point, merged over instances.
"""

import argparse
import collections
import pathlib
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def line_range(text):
    first, _, last = text.partition("-")
    return int(first), int(last or first)


def read_points(path):
    points = []
    lines = path.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        fail(f"{path}: not a Verilator coverage file")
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
        for key in ("f", "l", "page"):
            if key not in fields:
                fail(f"{path}:{number}: point without {key}")
        points.append((fields, int(match.group(2))))
    return points


def source_lines(fields):
    lines = set()
    for span in fields.get("S", fields["l"]).split(","):
        first, last = line_range(span)
        lines.update(range(first, last + 1))
    return lines


# Exclusions: file, line or range, the text of its first line, the reason
def read_exclusions(path, root):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            fail(f"{path}:{number}: want file, lines, first line text and reason, tab-separated")
        name, span, first_text, reason = fields
        if not re.fullmatch(r"\d+(-\d+)?", span):
            fail(f"{path}:{number}: bad line range {span}")
        source = root / name
        if not source.is_file():
            fail(f"{path}:{number}: no file {name}")
        first, last = line_range(span)
        source_text = source.read_text().splitlines()
        if last < first or last > len(source_text) or source_text[first - 1].strip() != first_text.strip():
            fail(f"{path}:{number}: stale, {name}:{first} no longer reads '{first_text.strip()}'")
        exclusions.append({"file": name, "first": first, "last": last, "reason": reason, "hits": 0})
    return exclusions


def excluded(exclusions, name, line):
    for entry in exclusions:
        if entry["file"] == name and entry["first"] <= line <= entry["last"]:
            entry["hits"] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", type=pathlib.Path, help="merged coverage.dat")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--exclude", type=pathlib.Path, help="exclusion file")
    parser.add_argument("--root", type=pathlib.Path, default=pathlib.Path("."))
    parser.add_argument("--known-miss", default="", help="measures allowed below target: line, branch")
    parser.add_argument("--uncovered", type=pathlib.Path, help="list of missed lines and branches")
    parser.add_argument("--unit", help="count the files of this unit of rtl/ alone")
    args = parser.parse_args()

    if not args.data.is_file():
        fail(f"no file {args.data}")
    exclusions = read_exclusions(args.exclude, args.root) if args.exclude else []
    if args.unit:
        exclusions = [entry for entry in exclusions if unit_of(entry["file"]) == args.unit]

    # Merge over instances
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    user_points = 0
    for fields, count in read_points(args.data):
        name = fields["f"]
        if not name.startswith("rtl/") or (args.unit and unit_of(name) != args.unit):
            continue
        kind = fields.get("t", "")
        if kind == "line":
            for line in source_lines(fields):
                if not excluded(exclusions, name, line):
                    line_hits[(name, line)] += count
        elif kind == "branch":
            line = int(fields["l"])
            if not excluded(exclusions, name, line):
                branch_hits[(name, line, fields.get("n", ""), fields.get("o", ""))] += count
        elif fields["page"].startswith("v_user"):
            user_points += 1
        else:
            fail(f"point of unknown kind '{kind}' in {name}:{fields['l']}")

    if not line_hits or not branch_hits:
        fail(f"no line or branch point of rtl/{args.unit or ''} in the data")
    for entry in exclusions:
        if entry["hits"] == 0:
            fail(f"exclusion {entry['file']}:{entry['first']}-{entry['last']} matches no point")

    # By unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        units[unit_of(name)][0] += 1
        units[unit_of(name)][1] += count > 0
    for (name, *_), count in branch_hits.items():
        units[unit_of(name)][2] += 1
        units[unit_of(name)][3] += count > 0
    total = [sum(unit[i] for unit in units.values()) for i in range(4)]

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    print(f"{'Unit':<8} {'Lines':>15} {'':>6}  {'Branches':>15}")
    for unit, (lines, lines_hit, branches, branches_hit) in sorted(units.items()) + [("total", total)]:
        print(f"{unit:<8} {lines_hit:>7}/{lines:<7} {percent(lines_hit, lines):5.1f}%  "
              f"{branches_hit:>7}/{branches:<7} {percent(branches_hit, branches):5.1f}%")
    print(f"{len(exclusions)} exclusions, {user_points} user cover points in rtl/")

    if args.uncovered:
        with args.uncovered.open("w") as out:
            for name, line in sorted(key for key, count in line_hits.items() if count == 0):
                out.write(f"line   {name}:{line}\n")
            for name, line, column, arm in sorted(key for key, count in branch_hits.items() if count == 0):
                out.write(f"branch {name}:{line} column {column} {arm}\n")

    failed = False
    known = set(args.known_miss.split())
    for measure, hit, count in (("line", total[1], total[0]), ("branch", total[3], total[2])):
        value = percent(hit, count)
        print(f"MEASURE coverage_{measure}_pct {value:.1f}")
        if value < args.target:
            if measure in known:
                print(f"coverage: {measure} coverage {value:.1f}% is below {args.target:.0f}%, a listed known miss")
            else:
                print(f"coverage: {measure} coverage {value:.1f}% is below {args.target:.0f}%")
                failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
