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
    parser.add_argument("--budget", type=float, default=4.0)
    parser.add_argument("--usable", type=float, default=15.7)
    args = parser.parse_args()

    drivers, loads = read_connections(pathlib.Path(args.top))
    folder = pathlib.Path(args.ports)
    units = {u for d in drivers.values() for u, _ in d} | {u for l in loads.values() for u, _ in l}
    delays = {u: read_ports(folder, u) for u in units}
    missing = sorted(u for u, d in delays.items() if d is None)

    # Each load of a glue signal is a load of every unit output behind it
    for derived, sources in GLUE.items():
        for source in sources:
            loads.setdefault(source, []).extend(loads.get(derived, []))

    failed = 0
    print("driver\tload\tout_ns\tin_ns\tsum_ns\tresult")
    pairs = sorted((out, load) for signal, outs in drivers.items() for out in outs
                   for load in loads.get(signal, []) if out[0] != load[0])
    for (out_unit, out_port), (in_unit, in_port) in pairs:
        if delays[out_unit] is None or delays[in_unit] is None:
            result, out_ns, in_ns = "no data", None, None
        else:
            out_ns = delays[out_unit].get(("out", out_port))
            in_ns = delays[in_unit].get(("in", in_port))
            if out_ns is None or in_ns is None:
                result = "unread or constant"
            elif out_ns <= args.budget and in_ns <= args.budget:
                result = "both within budget"
            elif out_ns <= args.budget:
                result = "driver within budget"
            elif in_ns <= args.budget:
                result = "load within budget"
            elif out_ns + in_ns <= args.usable:
                result = "neither, fits"
            else:
                result = "neither, too long"
        if result in ("no data", "neither, too long"):
            failed += 1
        text = lambda value: "-" if value is None else f"{value:.2f}"
        print(f"{out_unit}.{out_port}\t{in_unit}.{in_port}\t{text(out_ns)}\t{text(in_ns)}\t"
              f"{text(None if out_ns is None or in_ns is None else out_ns + in_ns)}\t{result}")
    if missing:
        print("no port delays for: " + " ".join(missing), file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
