#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults into the mutant table
# =============================================================================

import argparse
import hashlib
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "# Deliberate test faults, each applied to a copy of the tree only\nid\tunit\tfile\tline\tkind\told\tnew\ttest\twaiver\n"

# Unit tests, run in the simulator in a copy of the tree with {out} as the
# build folder, on one seed, the files each test covers (the edit lane test
# leaves the port wrapper out), and the folder of those files where it is not
# the unit's own. A drawn row runs every case of its testbench, and is narrowed
# by hand to the case that kills it. The time base has no unit testbench, so
# its rows run three top-level tests.
TESTS = {
    "mac":   ("make SIM_BUILD={out} sim-unit-mac", "*.sv"),
    "parse": ("make SIM_BUILD={out} sim-unit-parse SIM_UNIT_SEEDS_parse=1", "*.sv"),
    "fdb":   ("make SIM_BUILD={out} sim-unit-fdb", "*.sv"),
    "csr":   ("make SIM_BUILD={out} sim-unit-csr", "*.sv"),
    "corr":  ("make SIM_BUILD={out} sim-unit-corr SIM_UNIT_SEEDS_corr=1", "zt_corr_*.sv"),
    "qm":    ("make SIM_BUILD={out} sim-unit-qm", "*.sv"),
    "tod":   ("make SIM_BUILD={out} sim-run-tc_freq_step sim-run-tc_tod_step sim-run-pps_capture", "*.sv"),
    "ts":    ("make SIM_BUILD={out} sim-unit-ts SIM_UNIT_SEEDS_ts=1", "zt_corr_ts.sv", "corr"),
    "pdly":  ("make SIM_BUILD={out} sim-unit-pdly", "*.sv"),
    "servo": ("make SIM_BUILD={out} sim-unit-servo", "*.sv"),
    "gcl":   ("make SIM_BUILD={out} sim-unit-gcl SIM_UNIT_SEEDS_gcl=1", "*.sv"),
    "psf":   ("make SIM_BUILD={out} sim-unit-psf SIM_UNIT_SEEDS_psf=1", "*.sv"),
}


def folder(unit):
    """The RTL folder of a unit's rows."""
    return TESTS[unit][2] if len(TESTS[unit]) > 2 else unit

# Fault operators, the first that applies wins
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r" <= ", " < "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " | "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

# A line is control when a word of its names is one of these
CONTROL = {"if", "case", "else", "state", "valid", "ready", "en", "we", "req", "grant", "ack", "done",
           "busy", "full", "empty", "sof", "eof", "last", "first", "start", "stall", "drop", "push",
           "pop", "hit", "commit", "issue", "lock", "abort", "trig", "pend", "held"}
SKIP = re.compile(r"(module|input|output|parameter|localparam|typedef|import|logic|wire|"
                  r"function|endfunction|end|begin|default|assert|property|for)\b")


def mutate(text):
    """Apply the first operator that fits the code after any nonblocking assignment."""
    code = text.split("//")[0]
    depth, start = 0, 0
    for position, char in enumerate(code):
        depth += (char in "([{") - (char in ")]}")
        if depth == 0 and code.startswith("<=", position):
            start = position + 2
            break
    for old, new in OPERATORS:
        found = re.search(old, code[start:])
        if found:
            at = start + found.start()
            return text[:at] + new + text[at + len(found.group(0)):]
    return None


def candidates(unit, only=()):
    """Logic lines of a unit that an operator can change, outside assertions."""
    for path in sorted((ROOT / "rtl" / folder(unit)).glob(TESTS[unit][1])):
        if only and str(path.relative_to(ROOT)) not in only:
            continue
        checks = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            checks = (checks or stripped.startswith("`ifndef SYNTHESIS")) and stripped != "`endif"
            if checks or not stripped or stripped.startswith("//") or "\t" in text:
                continue
            if SKIP.match(stripped) or "rst_n" in stripped or mutate(stripped) is None:
                continue
            words = set(re.findall(r"[a-z]+", stripped.split("//")[0]))
            kind = "control" if words & CONTROL else "data"
            yield kind, f"{unit}\t{path.relative_to(ROOT)}\t{number}"


def builds(unit, rel, number, new):
    """The mutated unit must elaborate, so that no row has to leave the table."""
    with tempfile.TemporaryDirectory() as copy:
        shutil.copytree(ROOT / "rtl", pathlib.Path(copy) / "rtl")
        path = pathlib.Path(copy) / rel
        lines = path.read_text().splitlines()
        lines[number - 1] = re.match(r"\s*", lines[number - 1]).group(0) + new
        path.write_text("\n".join(lines) + "\n")
        rtl = pathlib.Path(copy) / "rtl"
        files = [rtl / "zt_pkg.sv", *sorted((rtl / "common").glob("*.sv"))]
        for listing in ("sram/sram.f", f"{folder(unit)}/{folder(unit)}.f"):
            files += [pathlib.Path(copy) / f for f in (rtl / listing).read_text().split()]
        result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                 "--top-module", f"zt_{folder(unit)}", *map(str, files)],
                                capture_output=True, cwd=copy)
        return result.returncode == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="zanzibar-tsn")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--file", action="append", default=[],
                        help="draw only from this file of the unit, given from the tree root")
    parser.add_argument("units", nargs="+", choices=sorted(TESTS))
    args = parser.parse_args()

    lines = args.table.read_text().splitlines() if args.table.exists() else []
    rows = [row for row in lines if not row.startswith(("#", "id\t"))]
    taken = {tuple(row.split("\t")[2:4]) for row in rows}
    next_id = max((int(row.split("\t")[0][1:]) for row in rows), default=0) + 1

    # Fixed random source for shuf
    with tempfile.NamedTemporaryFile() as source:
        for block in range(1 << 15):
            source.write(hashlib.sha256(f"{args.seed}:{block}".encode()).digest())
        source.flush()

        pools = {"control": [], "data": []}
        for unit in args.units:
            for kind, line in candidates(unit, args.file):
                if tuple(line.split("\t")[1:3]) not in taken:
                    pools[kind].append(line)

        drawn = []
        for kind, want in (("control", args.count // 2), ("data", args.count - args.count // 2)):
            order = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(pools[kind]),
                                   capture_output=True, text=True, check=True).stdout.splitlines()
            for line in order:
                if want == 0:
                    break
                unit, rel, number = line.split("\t")
                old = (ROOT / rel).read_text().splitlines()[int(number) - 1].strip()
                new = mutate(old)
                if builds(unit, rel, int(number), new):
                    drawn.append((unit, rel, number, kind, old, new))
                    want -= 1
            if want:
                sys.exit(f"draw.py: {want} {kind} lines short")

    # Append only
    with args.table.open("a") as table:
        if not lines:
            table.write(HEADER)
        for offset, (unit, rel, number, kind, old, new) in enumerate(drawn):
            table.write(f"M{next_id + offset:02d}\t{unit}\t{rel}\t{number}\t{kind}\t{old}\t{new}\t{TESTS[unit][0]}\t\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
