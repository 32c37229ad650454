#!/usr/bin/env python3
# =============================================================================
# boundary.py : timing of the paths between units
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
    """Figures of the unit constraints."""
    text = path.read_text()
    figures = {}
    for name in ("core_period", "core_uncertainty", "unit_max_delay", "unit_wire_delay"):
        match = re.search(rf"^set {name}\s+([0-9.]+)", text, re.M)
        if not match:
            raise SystemExit(f"{path}: no {name}")
        figures[name] = float(match.group(1))
    return figures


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
    """Port delays and paths through the unit, or None without a file."""
    path = folder / f"{unit}.ports"
    if not path.exists():
        return None
    delays = {}
    through = {}
    for line in path.read_text().splitlines():
        words = line.split("\t")
        if words[0] == "through" and len(words) == 4:
            through[(words[1], words[2])] = None if words[3] == "unconstrained" else float(words[3])
        elif words[0] in ("in", "out") and len(words) == 3:
            delays[(words[0], words[1])] = None if words[2] == "unconstrained" else float(words[2])
        else:
            raise SystemExit(f"{path}: unparsed line: {line}")
    return delays, through


def text(value):
    return "-" if value is None else f"{value:.2f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", default="rtl/zt_top.sv")
    parser.add_argument("--ports", default="build/boundary")
    parser.add_argument("--sdc", default="syn/zt_unit.sdc")
    parser.add_argument("--exceptions", nargs="*", default=["syn/zt_unit.sdc", "syn/zt_top.sdc"])
    args = parser.parse_args()

    figures = read_constraints(pathlib.Path(args.sdc))
    usable = figures["core_period"] - figures["core_uncertainty"]
    wire = figures["unit_wire_delay"]
    port_delay = figures["unit_max_delay"]
    share = usable - port_delay
    through_share = usable - 2 * port_delay

    drivers, loads = read_connections(pathlib.Path(args.top))
    folder = pathlib.Path(args.ports)
    units = {u for d in drivers.values() for u, _ in d} | {u for l in loads.values() for u, _ in l}
    read = {u: read_ports(folder, u) for u in units}
    missing = sorted(u for u, r in read.items() if r is None)
    if missing:
        print("no port delays for: " + " ".join(missing), file=sys.stderr)
        return 1
    delays = {u: r[0] for u, r in read.items()}
    through = {u: r[1] for u, r in read.items()}

    # Each load of a glue signal is a load of every unit output behind it
    for derived, sources in GLUE.items():
        for source in sources:
            loads.setdefault(source, []).extend(loads.get(derived, []))

    connections = sorted({(out, load) for signal, outs in drivers.items() for out in outs
                          for load in loads.get(signal, []) if out[0] != load[0]})
    arcs_from = {}
    for unit, pairs in through.items():
        for (in_port, out_port), delay in pairs.items():
            arcs_from.setdefault((unit, in_port), []).append((out_port, delay))
    through_out = {(unit, out_port) for unit, pairs in through.items() for _, out_port in pairs}

    # A connection from a register of one unit to a register of another holds
    # if one side with the wire is within the port delay that the other side
    # was laid out with. Each side must also be within the share of the period
    # that its own layout gives it. A side whose only timed paths cross its
    # unit is checked with the chains below.
    failed = 0
    print("# connections")
    print("driver\tload\tout_ns\tin_ns\tresult")
    for (out_unit, out_port), (in_unit, in_port) in connections:
        out_ns = delays[out_unit].get(("out", out_port))
        in_ns = delays[in_unit].get(("in", in_port))
        if out_ns is not None and in_ns is not None:
            if out_ns > share or in_ns > share:
                result = "over its share"
            elif out_ns + wire <= port_delay + 1e-9:
                result = "driver registered"
            elif in_ns + wire <= port_delay + 1e-9:
                result = "load registered"
            else:
                result = "neither registered"
        elif (out_unit, out_port) in through_out or (in_unit, in_port) in arcs_from:
            result = "through a unit, see chains"
        else:
            result = "unread or constant"
        if result in ("over its share", "neither registered"):
            failed += 1
        print(f"{out_unit}.{out_port}\t{in_unit}.{in_port}\t{text(out_ns)}\t{text(in_ns)}\t{result}")

    # A path that leaves a register of one unit, crosses a second unit without
    # a register and enters a third holds where one of the three layouts
    # covers it: the third unit's, if the path reaches it within the port
    # delay that it was laid out with, the first unit's, if the rest of the
    # path after it fits in its own port delay, or the second unit's, if both
    # outer ends with their wires fit in its port delays. A path that crosses
    # two units in a row cannot be closed unit by unit and fails.
    print("# chains")
    print("driver\tthrough\tload\tout_ns\tthrough_ns\tin_ns\ttotal_ns\tresult")
    chains = 0
    for (out_unit, out_port), (mid_unit, mid_in) in connections:
        out_ns = delays[out_unit].get(("out", out_port))
        if out_ns is None:
            continue
        for mid_out, through_ns in sorted(arcs_from.get((mid_unit, mid_in), [])):
            for driver, (end_unit, end_in) in connections:
                if driver != (mid_unit, mid_out):
                    continue
                in_ns = delays[end_unit].get(("in", end_in))
                ends = []
                if in_ns is not None:
                    ends.append((in_ns, False))
                if (end_unit, end_in) in arcs_from:
                    ends.append((None, True))
                for end_ns, onward in ends:
                    chains += 1
                    total = None
                    if through_ns is None:
                        result = "through path untimed"
                    elif onward:
                        result = "crosses two units"
                    elif through_ns > through_share:
                        result = "through over its share"
                    elif out_ns + through_ns + 2 * wire <= port_delay + 1e-9:
                        result = "load laid out for it"
                    elif through_ns + end_ns + 2 * wire <= port_delay + 1e-9:
                        result = "driver laid out for it"
                    elif out_ns + wire <= port_delay + 1e-9 and end_ns + wire <= port_delay + 1e-9:
                        result = "ends registered"
                    else:
                        result = "no layout covers it"
                    if through_ns is not None and end_ns is not None:
                        total = out_ns + wire + through_ns + wire + end_ns
                    if result not in ("load laid out for it", "driver laid out for it", "ends registered"):
                        failed += 1
                    print(f"{out_unit}.{out_port}\t{mid_unit}.{mid_in}>{mid_out}\t{end_unit}.{end_in}\t"
                          f"{text(out_ns)}\t{text(through_ns)}\t{text(end_ns)}\t{text(total)}\t{result}")

    # Every exception has its reason
    unexplained = [line for path in args.exceptions for line in unexplained_exceptions(pathlib.Path(path))]
    for line in unexplained:
        print(f"exception without its reason: {line}")
    print(f"# {len(connections)} connections, {chains} chains through a unit, {failed} failed")
    return 1 if failed or unexplained else 0


if __name__ == "__main__":
    sys.exit(main())
