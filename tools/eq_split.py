#!/usr/bin/env python3
# =============================================================================
# eq_split.py : eqcheck of a unit split at its kept modules
# =============================================================================

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import time

# -----------------------------------------------------------------------------
# Netlist reading
# -----------------------------------------------------------------------------

MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
INSTANCE_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(", re.M)
BOX_NOTE_RE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$", re.M)
PARAM_RE = re.compile(r"\.(\w+)\((.*?)\)(?:,\s*|$)")
SIZED_RE = re.compile(r"^\d+'s?([hdbo])([0-9a-fA-F_]+)$")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    """Module name to its text, in the order of the file."""
    with open(path) as handle:
        text = handle.read()
    modules = {}
    starts = [(m.start(), plain(m.group(1))) for m in MODULE_RE.finditer(text)]
    for index, (start, name) in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        modules[name] = text[start:end] + "\n"
    return modules


def instances(text, types):
    """Instance name to module name, for instances of the given types."""
    found = {}
    for match in INSTANCE_RE.finditer(text):
        kind, name = plain(match.group(1)), plain(match.group(2))
        if kind in types:
            found[name] = kind
    return found


def base_of(name, kept):
    """The source module of a netlist variant such as m__1a2b3c4d or m$1."""
    for module in sorted(kept, key=len, reverse=True):
        if name == module or re.fullmatch(re.escape(module) + r"(__[0-9a-f]+)?(\$v?\d+)*", name):
            return module
    return None


def parameter_value(value):
    match = SIZED_RE.match(value)
    if not match:
        return value
    radix = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(1).lower()]
    number = int(match.group(2).replace("_", ""), radix)
    if "'s" in value:
        width = int(value.split("'")[0])
        if number >= 1 << (width - 1):
            number -= 1 << width
    return str(number)


def box_notes(path):
    """Box name of a reference to its source module and parameters."""
    notes = {}
    with open(path) as handle:
        text = handle.read()
    for match in BOX_NOTE_RE.finditer(text):
        params = [(k, parameter_value(v)) for k, v in PARAM_RE.findall(match.group(3))]
        notes[match.group(1)] = (match.group(2), tuple(params))
    return notes


def box_names(path):
    with open(path) as handle:
        return {plain(m.group(1)) for m in MODULE_RE.finditer(handle.read())}


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------


class Split:
    def __init__(self, args):
        self.args = args
        self.kept = args.keep.split()
        self.refs = {}
        self.failures = []
        self.rows = []

    def log(self, text):
        print(text, flush=True)

    def run(self, command, log_path):
        with open(log_path, "w") as log:
            return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode

    def reference(self, module, params, folder, boxes=True):
        """The reference of one module, its kept modules as boxes."""
        os.makedirs(folder, exist_ok=True)
        command = [self.args.gatesyn, "ref", "--top", module, "--boxes-by-parameters"]
        for key, value in params:
            command += ["-G", f"{key}={value}"]
        for lib in self.args.lib:
            command += ["--lib", lib]
        for box in self.kept if boxes else []:
            if box != module:
                command += ["--blackbox", box]
        command += ["--findings", os.path.join(folder, "findings.txt"), "-o", os.path.join(folder, "ref.v"),
                    "-f", self.args.flist]
        if self.run(command, os.path.join(folder, "ref.log")) != 0:
            raise SystemExit(f"FAIL eq-split {self.args.unit}: no reference of {module} {params}")
        findings = os.path.join(folder, "findings.txt")
        with open(findings) as handle:
            for line in handle:
                if line.startswith("stop"):
                    raise SystemExit(f"FAIL eq-split {self.args.unit}: reference of {module} refused")
                if not re.match(r"^(wire|memory|module|file|box) ", line):
                    self.log(f"NOTE eq-split {self.args.unit}: {module} reference finding {line.rstrip()}")
        return os.path.join(folder, "ref.v")

    def job(self, folder, golden, candidate, top1, top2, ports, extra_inputs=None, hints=True, boxes=True):
        """Job file of one part; only the ports that the part has are named."""
        lines = ["input_paths:"]
        if boxes:
            lines.append("  - ['in/ref.v', 'in/ref.v.boxes']")
            lines.append("  - ['in/net.v', 'in/ref.v.boxes']")
        else:
            lines.append("  - ['in/ref.v']")
            lines.append("  - ['in/net.v']")
        libs = ", ".join(f"'{lib}'" for lib in self.args.lib)
        clocks = [c for c in self.args.clock if c in ports]
        resets = [r for r in self.args.reset if r.split(":")[0].strip() in ports]
        lines += [f"verilog_design1_top: '{top1}'",
                  f"verilog_design2_top: '{top2}'",
                  f"liberty_files: [{libs}]",
                  "mode: replace",
                  f"golden_x: {self.args.golden_x}",
                  "coarse_cells: true" if boxes else "coarse_cells: false"]
        if clocks:
            lines.append("clock: [" + ", ".join(f"'{c}'" for c in clocks) + "]")
        if len(clocks) > 1:
            lines.append("control_rule: off")
        if resets:
            lines.append("reset: {" + ", ".join(resets) + "}")
            lines.append(f"reset_cycles: {self.args.reset_cycles}")
        if hints and self.args.stages:
            lines.append("hints: ['in/stages']")
        lines += [f"budget_wall_s: {self.args.budget}",
                  f"threads: {self.args.threads}",
                  "report_json: report.json",
                  "log_file: eq.log"]
        with open(os.path.join(folder, "job.yaml"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return clocks, resets

    def check(self, part, folder, cells):
        start = time.time()
        with open(os.path.join(folder, "eq.out"), "w") as out:
            rc = subprocess.run([self.args.eqcheck, "--config", "job.yaml"], cwd=folder, stdout=out,
                                stderr=subprocess.STDOUT).returncode
        seconds = int(time.time() - start)
        verdict = ""
        with open(os.path.join(folder, "eq.out")) as out:
            for line in out:
                if "Verdict:" in line:
                    verdict = line.strip()
        result = "pass" if rc == 0 else f"fail (exit {rc})"
        self.rows.append((part, cells, result, seconds))
        self.log(f"{'PASS' if rc == 0 else 'FAIL'} eq-split {self.args.unit} {part}: exit {rc}, {seconds} s, "
                 f"{cells} cells {verdict}")
        if rc != 0:
            self.failures.append(part)

    # -------------------------------------------------------------------------
    # Parts
    # -------------------------------------------------------------------------

    def parts(self):
        """Each module of the netlist with the source module and parameters it stands for."""
        netlist = read_modules(self.args.netlist)
        unit = self.args.unit
        if unit not in netlist:
            raise SystemExit(f"FAIL eq-split {unit}: {unit} not in {self.args.netlist}")
        variants = {name: base_of(name, self.kept) for name in netlist if name != unit}
        missing = [name for name, base in variants.items() if base is None]
        if missing:
            raise SystemExit(f"FAIL eq-split {unit}: modules not in the kept list: {' '.join(missing)}")
        found = sorted(set(variants.values()))
        if found != sorted(self.kept):
            self.log(f"NOTE eq-split {unit}: kept modules in the netlist: {' '.join(found)}")

        # From the top down: each variant takes the parameters of its places
        stands_for = {unit: (unit, ())}
        order = [unit]
        queue = [unit]
        while queue:
            name = queue.pop(0)
            base, params = stands_for[name]
            folder = os.path.join(self.args.out, "refs", safe(name))
            ref = self.reference(base, params, folder)
            self.refs[name] = folder
            notes = box_notes(ref + ".boxes")
            boxes = box_names(ref + ".boxes")
            with open(ref) as handle:
                ref_places = instances(handle.read(), boxes)
            net_places = instances(netlist[name], set(variants))
            if set(net_places) != {i for i, b in ref_places.items() if b in notes or base_of(b, self.kept)}:
                raise SystemExit(f"FAIL eq-split {unit}: places of kept modules in {name} differ between "
                                 f"reference and netlist")
            self.check_controls(name, ref)
            for place, variant in net_places.items():
                box = ref_places[place]
                meaning = notes.get(box, (box, ()))
                if variant in stands_for and stands_for[variant] != meaning:
                    raise SystemExit(f"FAIL eq-split {unit}: {variant} stands for two parameter sets")
                if variant not in stands_for:
                    stands_for[variant] = meaning
                    order.append(variant)
                    queue.append(variant)
        return netlist, stands_for, order

    def check_controls(self, name, ref):
        """Kept modules must take the unit's own clock and reset, as the parts are checked from that reset."""
        with open(ref) as handle:
            text = handle.read()
        boxes = box_names(ref + ".boxes")
        for match in re.finditer(r"^\s*(\S+)\s+(\S+)\s*\((.*?)\);", text, re.M | re.S):
            if plain(match.group(1)) not in boxes or not base_of(notes_base(match.group(1)), self.kept):
                continue
            pins = dict(re.findall(r"\.(\w+)\(([^()]*)\)", match.group(3)))
            for control in self.args.clock + [r.split(":")[0].strip() for r in self.args.reset]:
                if control in pins and pins[control].strip() != control:
                    raise SystemExit(f"FAIL eq-split {self.args.unit}: {plain(match.group(2))} in {name} takes "
                                     f"{control} from {pins[control].strip()}, not from the port")

    def module_job(self, netlist, name, stands_for):
        base, params = stands_for[name]
        folder = os.path.join(self.args.out, "part_" + safe(name))
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(os.path.join(folder, "in"))
        ref_folder = self.refs[name]
        shutil.copy(os.path.join(ref_folder, "ref.v"), os.path.join(folder, "in", "ref.v"))
        shutil.copy(os.path.join(ref_folder, "ref.v.boxes"), os.path.join(folder, "in", "ref.v.boxes"))

        # The candidate is the module alone, its kept modules renamed to the boxes of the reference
        with open(os.path.join(ref_folder, "ref.v")) as handle:
            ref_places = instances(handle.read(), box_names(os.path.join(ref_folder, "ref.v.boxes")))
        text = netlist[name]
        variants = {v for v in netlist if v != self.args.unit}

        def rename(match):
            kind, place = plain(match.group(1)), plain(match.group(2))
            if kind in variants:
                return match.group(0).replace(match.group(1), ref_places[place], 1)
            return match.group(0)

        text = INSTANCE_RE.sub(rename, text)
        with open(os.path.join(folder, "in", "net.v"), "w") as handle:
            handle.write(text)
        if self.args.stages:
            shutil.copytree(self.args.stages, os.path.join(folder, "in", "stages"), copy_function=os.link)
        header = text[: text.index(";")]
        ports = set(re.findall(r"[\w$]+", header.split("(", 1)[1]))
        ref_top = read_first_module(os.path.join(folder, "in", "ref.v"))
        self.job(folder, "in/ref.v", "in/net.v", ref_top, plain(name), ports)
        cells = len(re.findall(r"^\s*sg13g2_\w+\s", text, re.M))
        label = base + "".join(f" {k}={v}" for k, v in params) + ("" if name == base else f" ({name})")
        self.check(label, folder, cells)

    def whole_job(self):
        """The RTL of the whole unit against the netlist of synthesis, with the stages of that run as hints."""
        folder = os.path.join(self.args.out, "part_rtl")
        shutil.rmtree(folder, ignore_errors=True)
        ref = self.reference(self.args.unit, (), os.path.join(self.args.out, "refs", "whole"), boxes=False)
        os.makedirs(os.path.join(folder, "in"))
        shutil.copy(ref, os.path.join(folder, "in", "ref.v"))
        shutil.copy(ref + ".boxes", os.path.join(folder, "in", "ref.v.boxes"))
        shutil.copy(self.args.netlist, os.path.join(folder, "in", "net.v"))
        if self.args.stages:
            shutil.copytree(self.args.stages, os.path.join(folder, "in", "stages"), copy_function=os.link)
        with open(self.args.netlist) as handle:
            text = handle.read()
        header = text[text.index("module " + self.args.unit + "("):]
        header = header[: header.index(";")]
        ports = set(re.findall(r"[\w$]+", header.split("(", 1)[1]))
        self.job(folder, "in/ref.v", "in/net.v", self.args.unit, self.args.unit, ports)
        cells = count_cells(self.args.netlist, self.args.unit)
        self.check("RTL against the netlist of synthesis", folder, cells)
        return not self.failures

    def layout_job(self):
        """The routed netlist against the netlist of synthesis that was laid out."""
        folder = os.path.join(self.args.out, "part_routed")
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(os.path.join(folder, "in"))
        shutil.copy(self.args.netlist, os.path.join(folder, "in", "ref.v"))
        shutil.copy(self.args.routed, os.path.join(folder, "in", "net.v"))
        with open(self.args.routed) as handle:
            text = handle.read()
        header = text[text.index("module " + self.args.unit):]
        header = header[: header.index(";")]
        ports = set(re.findall(r"[\w$]+", header.split("(", 1)[1]))
        self.job(folder, "in/ref.v", "in/net.v", self.args.unit, self.args.unit, ports, hints=False, boxes=False)
        cells = count_cells(self.args.routed, self.args.unit)
        self.check("routed netlist against the netlist of synthesis", folder, cells)


def count_cells(path, top):
    """Library cells of a netlist, each kept module counted at every place."""
    modules = read_modules(path)
    own = {name: len(re.findall(r"^\s*(?:sg13g2|RM_IHPSG13)_\w+\s", text, re.M)) for name, text in modules.items()}
    places = {name: instances(text, set(modules)) for name, text in modules.items()}
    totals = {}

    def total(name):
        if name not in totals:
            totals[name] = own[name] + sum(total(kind) for kind in places[name].values())
        return totals[name]

    return total(top)


def notes_base(name):
    return re.sub(r"__[0-9a-f]+$", "", plain(name))


def read_first_module(path):
    with open(path) as handle:
        return plain(MODULE_RE.search(handle.read()).group(1))


def safe(name):
    return re.sub(r"[^\w.]", "_", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--keep", required=True, help="kept modules, as given to synthesis")
    parser.add_argument("--netlist", required=True, help="hierarchical netlist of synthesis")
    parser.add_argument("--routed", required=True, help="flat netlist of the layout")
    parser.add_argument("--stages", default="")
    parser.add_argument("--flist", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--reset", action="append", default=[])
    parser.add_argument("--reset-cycles", default="4")
    parser.add_argument("--golden-x", default="free")
    parser.add_argument("--budget", default="1800")
    parser.add_argument("--threads", default="2")
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", default="", help="run only the parts whose names contain this")
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()

    args.reset = [r.strip() for entry in args.reset for r in entry.split(",") if r.strip()]
    args.out = os.path.realpath(args.out)
    os.makedirs(args.out, exist_ok=True)
    split = Split(args)

    # The whole unit first, as its stages guide the search; module by module,
    # without such hints, only where that gives no answer
    if args.only in ("", "rtl"):
        whole = split.whole_job()
    else:
        whole = False
    if not whole and args.only != "rtl" and args.only != "routed":
        netlist, stands_for, order = split.parts()
        split.log(f"eq-split {args.unit}: {len(order)} modules")
        split.failures = []
        for name in order:
            if args.only and args.only not in name:
                continue
            split.module_job(netlist, name, stands_for)
    if args.only in ("", "routed"):
        split.layout_job()

    with open(os.path.join(args.out, "summary.tsv"), "w") as handle:
        for part, cells, result, seconds in split.rows:
            handle.write(f"{part}\t{cells}\t{result}\t{seconds}\n")
    if split.failures:
        print(f"FAIL eq-split {args.unit}: {len(split.failures)} of {len(split.rows)} parts not proved")
        return 1
    print(f"PASS eq-split {args.unit}: all {len(split.rows)} parts proved")
    return 0


if __name__ == "__main__":
    sys.exit(main())
