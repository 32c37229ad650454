#!/usr/bin/env python3
# =============================================================================
# boundary.py : port budget of every path between units
# =============================================================================

import argparse
import pathlib
import re
import sys

# Signals of zt_top that glue logic builds from unit outputs
GLUE = {
    "core_ready":   ["qm_ready", "fdb_ready"],
    "port_evt":     ["mac_evt", "parse_evt", "qm_evt", "corr_evt", "pdly_evt", "psf_evt", "gcl_evt"],
    "class_evt":    ["qm_class_evt", "corr_class_evt"],
    "glob_evt":     ["fdb_evt", "corr_glob_evt", "pdly_glob_evt"],
    "eg_port_cfg":  ["port_cfg", "link_delay"],
    "tod_cfg_used": ["tod_cfg", "servo_en"],
}

INSTANCE = re.compile(r"^\s*(zt_\w+)\s*(?:#\s*\([^;]*?\))?\s*u_\w+\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([A-Za-z_]\w*)")


def read_connections(top):
    drivers = {}
    loads = {}
    for unit, body in INSTANCE.findall(top.read_text()):
        if unit == "zt_rst_sync":
            continue
        for port, signal in CONNECTION.findall(body):
            if port in ("i_clk", "i_rst_n", "i_rx_clk", "i_rx_rst_n"):
                continue
            if port.startswith("o_"):
                drivers.setdefault(signal, []).append((unit, port))
            elif port.startswith("i_"):
                loads.setdefault(signal, []).append((unit, port))
    return drivers, loads


def read_constraints(path):
    """Figures and stated port shares of the unit constraints."""
    text = path.read_text()
    figures = {}
    for name in ("core_period", "core_uncertainty", "unit_max_delay", "unit_wire_delay"):
        match = re.search(rf"^set {name}\s+([0-9.]+)", text, re.M)
        if not match:
            raise SystemExit(f"{path}: no {name}")
        figures[name] = float(match.group(1))
    match = re.search(r"^set port_budgets \{(.*?)^\}", text, re.M | re.S)
    words = match.group(1).split() if match else []
    if len(words) % 3:
        raise SystemExit(f"{path}: port_budgets is not a list of unit, port and share")
    budgets = {(words[i], words[i + 1]): float(words[i + 2]) for i in range(0, len(words), 3)}
    return figures, budgets


# Commands that take paths out of timing or change their checks
EXCEPTIONS = re.compile(r"^\s*(set_false_path|set_multicycle_path|set_clock_groups|set_max_delay|set_min_delay|"
                        r"set_disable_timing|set_case_analysis)\b")


def unexplained_exceptions(path):
    """Exceptions with no comment above them in their group of lines."""
    lines = path.read_text().splitlines()
    found = []
    for number, line in enumerate(lines):
        if not EXCEPTIONS.match(line):
            continue
        above = number - 1
        explained = False
        while above >= 0 and lines[above].strip():
            if lines[above].lstrip().startswith("#"):
                explained = True
                break
            above -= 1
        if not explained:
            found.append(f"{path}:{number + 1}: {line.strip()}")
    return found


def read_ports(folder, unit):
    delays = {}
    path = folder / f"{unit}.ports"
    if not path.exists():
        return None
    for line in path.read_text().splitlines():
        direction, bus, value = line.split("\t")
        delays[(direction, bus)] = None if value == "unconstrained" else float(value)
    return delays


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", default="rtl/zt_top.sv")
    parser.add_argument("--ports", default="build/boundary")
    parser.add_argument("--sdc", default="syn/zt_unit.sdc")
    parser.add_argument("--exceptions", nargs="*", default=["syn/zt_unit.sdc", "syn/zt_top.sdc"])
    args = parser.parse_args()

    figures, budgets = read_constraints(pathlib.Path(args.sdc))
    usable = figures["core_period"] - figures["core_uncertainty"]
    wire = figures["unit_wire_delay"]
    default_share = usable - figures["unit_max_delay"]

    drivers, loads = read_connections(pathlib.Path(args.top))
    folder = pathlib.Path(args.ports)
    units = {u for d in drivers.values() for u, _ in d} | {u for l in loads.values() for u, _ in l}
    delays = {u: read_ports(folder, u) for u in units}
    missing = sorted(u for u, d in delays.items() if d is None)
    unknown = sorted(f"{u}.{p}" for u, p in budgets if u not in units)

    # Each load of a glue signal is a load of every unit output behind it
    for derived, sources in GLUE.items():
        for source in sources:
            loads.setdefault(source, []).extend(loads.get(derived, []))

    # A connection holds if the shares of its two sides and the wire fit in
    # the period, or if one side is quick enough for the port delay that the
    # other side was laid out with. Each side must also be within its own
    # share, as its layout assumes.
    failed = 0
    used = set()
    print("driver\tload\tout_ns\tin_ns\tout_share\tin_share\tresult")
    pairs = sorted((out, load) for signal, outs in drivers.items() for out in outs
                   for load in loads.get(signal, []) if out[0] != load[0])
    for (out_unit, out_port), (in_unit, in_port) in pairs:
        out_share = budgets.get((out_unit, out_port), default_share)
        in_share = budgets.get((in_unit, in_port), default_share)
        used.update({(out_unit, out_port), (in_unit, in_port)})
        out_ns = in_ns = None
        if delays[out_unit] is None or delays[in_unit] is None:
            result = "no data"
        else:
            out_ns = delays[out_unit].get(("out", out_port))
            in_ns = delays[in_unit].get(("in", in_port))
            if out_ns is None or in_ns is None:
                result = "unread or constant"
            elif out_ns > out_share or in_ns > in_share:
                result = "over its share"
            elif out_share + wire + in_share <= usable + 1e-9:
                result = "shares stated"
            elif out_ns + wire <= usable - in_share + 1e-9:
                result = "driver registered"
            elif in_ns + wire <= usable - out_share + 1e-9:
                result = "load registered"
            else:
                result = "neither registered, no shares stated"
        if result in ("no data", "over its share", "neither registered, no shares stated"):
            failed += 1
        text = lambda value: "-" if value is None else f"{value:.2f}"
        print(f"{out_unit}.{out_port}\t{in_unit}.{in_port}\t{text(out_ns)}\t{text(in_ns)}\t"
              f"{out_share:.2f}\t{in_share:.2f}\t{result}")

    # Every stated share names a port of a connection, and every exception
    # has its reason
    stale = sorted(f"{u}.{p}" for u, p in budgets if (u, p) not in used) + unknown
    unexplained = [line for path in args.exceptions for line in unexplained_exceptions(pathlib.Path(path))]
    for line in stale:
        print(f"stated share on no connection: {line}")
    for line in unexplained:
        print(f"exception without its reason: {line}")
    if missing:
        print("no port delays for: " + " ".join(missing), file=sys.stderr)
    return 1 if failed or stale or unexplained or missing else 0


if __name__ == "__main__":
    sys.exit(main())
