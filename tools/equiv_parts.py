#!/usr/bin/env python3
# ============================================================================
# equiv_parts.py : eqcheck proof of a hierarchical netlist, module by module
# ============================================================================
import argparse
import collections
import gzip
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"
INSTANCE = re.compile(rf"^\s*({NAME})\s+({NAME})\s*\((.*?)\)\s*;", re.M | re.S)
PIN = re.compile(r"\.(\w+)\s*\(([^()]*)\)")
DECLARATION = re.compile(rf"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?({NAME})\s*;", re.M)
TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\s*\[\d+\])?|\d+'[bhd][0-9a-fA-F]+")
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\w+)\s*#\((.*)\)\s*$", re.M)
BOX_PARAM = re.compile(r"\.(\w+)\((\d+)'s?h([0-9a-fA-F]+)\)")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


class ProofError(Exception):
    pass


def plain_name(name):
    return re.sub(r"[^\w$]", "_", name.lstrip("\\"))


def bare(token):
    return re.sub(r"\s+", "", token.strip()).lstrip("\\")


# ----------------------------------------------------------------------------
# Netlist modules
# ----------------------------------------------------------------------------
def liberty_outputs(paths):
    """Output pins of every library cell."""
    outputs = collections.defaultdict(set)
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = pin = None
        with opener(path, "rt") as handle:
            for line in handle:
                match = re.match(r'\s*cell\s*\(\s*"?([\w$]+)"?\s*\)', line)
                if match:
                    cell, pin = match.group(1), None
                    continue
                match = re.match(r'\s*(?:pin|bus)\s*\(\s*"?([\w$]+)"?\s*\)', line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r"\s*direction\s*:\s*(\w+)", line)
                if match and cell and pin and match.group(1) == "output":
                    outputs[cell].add(pin)
    return outputs


class Module:
    def __init__(self, name, text, outputs):
        self.name = name
        self.text = text
        self.ports = collections.OrderedDict()
        self.vectors = {}
        for kind, msb, lsb, signal in DECLARATION.findall(text):
            width = (msb, lsb) if msb else None
            if kind == "wire":
                self.vectors[bare(signal)] = width
            else:
                self.ports[bare(signal)] = (kind, width)
                self.vectors[bare(signal)] = width
        self.instances = []
        body = text[text.index(";") + 1:]
        for cell, instance, pins in INSTANCE.findall(body):
            if cell in KEYWORDS:
                continue
            self.instances.append((cell, bare(instance), dict((pin, value) for pin, value in PIN.findall(pins))))
        self.outputs = outputs

    def connect(self, netlist):
        """Drivers and readers of every bit, from ports, pins and assigns."""
        self.drivers = collections.Counter()
        self.readers = collections.Counter()
        for port, (kind, _) in self.ports.items():
            for bit in self.bits(port):
                (self.drivers if kind == "input" else self.readers)[bit] += 1
        for cell, _, pins in self.instances:
            for pin, expression in pins.items():
                child = netlist.get(cell)
                if child is not None:
                    kind = child.ports.get(pin, ("inout",))[0]
                elif cell in self.outputs:
                    kind = "output" if pin in self.outputs[cell] else "input"
                else:
                    kind = "inout"
                for bit in self.expand(expression):
                    if kind != "input":
                        self.drivers[bit] += 1
                    if kind != "output":
                        self.readers[bit] += 1
        for left, right in re.findall(r"^\s*assign\s+(.*?)\s*=\s*(.*?);", self.text, re.M | re.S):
            for bit in self.expand(left):
                self.drivers[bit] += 1
            for token in TOKEN.findall(right):
                for bit in self.expand(token):
                    self.readers[bit] += 1

    def bits(self, port):
        kind, width = self.ports[port]
        if width is None:
            return [port]
        msb, lsb = int(width[0]), int(width[1])
        step = -1 if msb >= lsb else 1
        return [f"{port}[{index}]" for index in range(msb, lsb + step, step)]

    def expand(self, expression):
        """Bits of a connection, most significant first."""
        bits = []
        for part in expression.strip().strip("{}").split(","):
            part = bare(part)
            if not part:
                continue
            if self.vectors.get(part):
                msb, lsb = (int(value) for value in self.vectors[part])
                step = -1 if msb >= lsb else 1
                bits += [f"{part}[{index}]" for index in range(msb, lsb + step, step)]
            else:
                bits.append(part)
        return bits

    def spell(self, bit):
        name = bit.split("[")[0]
        if re.fullmatch(r"[A-Za-z_][\w$]*", name) and (bit == name or self.vectors.get(name)):
            return bit
        return f"\\{bit} "

    def driven(self, bit):
        return bool(re.fullmatch(r"\d+'[bhd][0-9a-fA-F]+", bit)) or self.drivers[bit] > 0


def read_netlist(path, outputs):
    modules = {}
    for match in re.finditer(rf"^module\s+({NAME})\s*\(.*?^endmodule\b", path.read_text(), re.M | re.S):
        modules[match.group(1)] = Module(match.group(1), match.group(0), outputs)
    for module in modules.values():
        module.connect(modules)
    return modules


def dead_ports(netlist):
    """Port bits that layout left without a driver, and the nets to tie."""
    dead_inputs = collections.defaultdict(set)
    dead_pins = collections.defaultdict(list)
    problems = []
    for parent in netlist.values():
        for cell, instance, pins in parent.instances:
            child = netlist.get(cell)
            if child is None:
                continue
            for port, (kind, _) in child.ports.items():
                inside = child.bits(port)
                outside = parent.expand(pins.get(port, "")) or [None] * len(inside)
                if len(outside) != len(inside):
                    problems.append(f"{parent.name}: {instance}.{port} has {len(outside)} of {len(inside)} bits")
                    continue
                for index, (net, bit) in enumerate(zip(outside, inside)):
                    if net is None:
                        if kind == "input":
                            problems.append(f"{parent.name}: {instance}.{bit} is not connected")
                        continue
                    if kind == "input" and not parent.driven(net):
                        if child.readers[bit]:
                            problems.append(f"{parent.name}: {instance}.{bit} is read but has no driver")
                        dead_inputs[cell].add(bit)
                        dead_pins[parent.name].append((instance, port, len(inside) - 1 - index, len(inside), net))
                    if kind == "output" and not child.driven(bit) and parent.readers[net]:
                        problems.append(f"{parent.name}: {instance}.{bit} is read but has no driver")

    # A net that is tied for the proof may feed nothing but such pins
    for parent, pins in dead_pins.items():
        for net, count in collections.Counter(net for *_, net in pins).items():
            if netlist[parent].readers[net] > count:
                problems.append(f"{parent}: {net} has no driver and is read")
    return dead_inputs, dead_pins, problems


def dead_outputs(module):
    return {bit for port, (kind, _) in module.ports.items() if kind == "output"
            for bit in module.bits(port) if not module.driven(bit)}


# ----------------------------------------------------------------------------
# Reference and job
# ----------------------------------------------------------------------------
def read_file_list(path):
    files, includes, defines = [], [], []
    for line in path.read_text().splitlines():
        for word in re.sub(r"//.*$", "", line).split():
            if word.startswith("+incdir+"):
                includes += [str(path.parent / folder) for folder in word[8:].split("+") if folder]
            elif word.startswith("+define+"):
                defines += [name for name in word[8:].split("+") if name]
            else:
                files.append(str(path.parent / word))
    return files, includes, defines


def write_reference(args, sources, module, params, folder):
    files, includes, defines = sources
    command = ["gatesyn", "ref", "--top", module, "--hierarchical", "--boxes-by-parameters",
               "-o", str(folder / "in" / "reference.v")]
    for lib in args.lib:
        command += ["--lib", lib]
    for include in includes:
        command += ["-I", include]
    for name in defines + args.define:
        command += ["-D", name]
    for key, value in sorted(params.items()):
        command += ["-G", f"{key}={value}"]
    for kept in args.kept:
        if kept != module:
            command += ["--blackbox", kept]
    result = subprocess.run(command + files, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    (folder / "reference.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        raise ProofError(f"reference of {module} failed, see {folder / 'reference.log'}")


def box_notes(boxes_path):
    notes = {}
    for name, module, values in BOX_NOTE.findall(boxes_path.read_text()):
        params = {key: int(digits, 16) for key, _, digits in BOX_PARAM.findall(values)}
        notes[name] = (module, params)
    return notes


def tie_reference_pins(text, pins):
    """Set box input bits that the netlist leaves undriven to 0."""
    declarations, assigns = [], []
    for number, (instance, port, index, width, _) in enumerate(pins):
        pattern = re.compile(rf"(^\s*{NAME}\s+\\?{re.escape(instance)}\s*\(.*?\.{port}\()([^()]*)(\))", re.M | re.S)
        match = pattern.search(text)
        if match is None:
            raise ProofError(f"the reference has no pin {instance}.{port}")
        wire = f"proof_tie_{number}"
        declarations.append(f"  wire [{width - 1}:0] {wire};\n")
        assigns.append(f"  assign {wire} = {match.group(2)};\n")
        parts = []
        if index < width - 1:
            parts.append(f"{wire}[{width - 1}:{index + 1}]")
        parts.append("1'b0")
        if index > 0:
            parts.append(f"{wire}[{index - 1}:0]")
        text = text[:match.start(2)] + "{" + ", ".join(parts) + "}" + text[match.end(2):]
    end = text.rindex("endmodule")
    text = text[:end] + "".join(assigns) + text[end:]
    header = text.index(";") + 1
    return text[:header] + "\n" + "".join(declarations) + text[header:]


def wrapper(name, module, netlist_module, tied, masked):
    """Top of one side: the module with dead outputs masked and, on the
    netlist side, its undriven inputs tied."""
    lines = [f"module {name}({', '.join(netlist_module.ports)});"]
    connections = []
    for port, (kind, width) in netlist_module.ports.items():
        vector = f"[{width[0]}:{width[1]}] " if width else ""
        lines.append(f"  {kind} {vector}{port};")
        bits = netlist_module.bits(port)
        if kind == "input" and any(bit in tied for bit in bits):
            value = ", ".join("1'b0" if bit in tied else bit for bit in bits)
            connections.append(f".{port}({{{value}}})")
        elif kind == "output":
            lines.append(f"  wire {vector}proof_{port};")
            value = ", ".join("1'b0" if bit in masked else f"proof_{bit}" for bit in bits)
            lines.append(f"  assign {port} = {{{value}}};")
            connections.append(f".{port}(proof_{port})")
        else:
            connections.append(f".{port}({port})")
    lines.append(f"  {module} u ({', '.join(connections)});")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def write_job(args, folder):
    libs = ", ".join(f"'{os.path.abspath(lib)}'" for lib in args.lib)
    lines = [
        "input_paths:",
        "  - ['in/reference.v', 'in/reference.v.boxes']",
        "  - ['in/netlist.v', 'in/reference.v.boxes']",
        "verilog_design1_top: 'proof_golden'",
        "verilog_design2_top: 'proof_netlist'",
        f"liberty_files: [{libs}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: ['clk']",
        f"budget_wall_s: {args.budget}",
        "report_json: report.json",
        "log_file: equiv.log",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------
def prove(args, sources, netlist, name, module, params, dead_inputs, dead_pins):
    folder = args.work / plain_name(name)
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "in").mkdir(parents=True)
    write_reference(args, sources, module, params, folder)
    part = netlist[name]
    masked = dead_outputs(part) if name != args.top else set()
    tied = dead_inputs.get(name, set())

    # Kept modules below take the box names of the reference, by instance
    reference_path = folder / "in" / "reference.v"
    reference = reference_path.read_text()
    golden = re.search(rf"^module\s+{module}\s*\(.*?^endmodule\b", reference, re.M | re.S)
    if golden is None:
        raise ProofError(f"the reference of {module} has no module {module}")
    boxes = {instance: cell for cell, instance, _ in
             (match for match in INSTANCE.findall(golden.group(0)) if match[0] not in KEYWORDS)}
    boxes = {bare(instance): cell for instance, cell in boxes.items()}
    notes = box_notes(folder / "in" / "reference.v.boxes")
    text = part.text
    renames, below = {}, []
    for cell, instance, _ in part.instances:
        if cell not in netlist:
            continue
        box = boxes.get(instance)
        if box is None:
            raise ProofError(f"{name}: instance {instance} of {cell} is not in the RTL")
        if renames.setdefault(cell, box) != box:
            raise ProofError(f"{name}: {cell} stands for two modules of the RTL")
        below.append((cell, *notes.get(box, (box, {}))))
    for cell, box in renames.items():
        text = re.sub(rf"^(\s*){re.escape(cell)}(\s)", lambda match: match.group(1) + box + match.group(2),
                      text, flags=re.M)
    text = re.sub(rf"^module\s+{re.escape(name)}(\s)", lambda match: "module " + plain_name(name) + match.group(1),
                  text, count=1)

    # Nets that layout left undriven before boxes whose module never reads them
    ties = sorted({net for *_, net in dead_pins.get(name, [])})
    if ties:
        end = text.rindex("endmodule")
        text = text[:end] + "".join(f" assign {part.spell(net)} = 1'b0;\n" for net in ties) + text[end:]
        reference = reference[:golden.start()] + tie_reference_pins(golden.group(0), dead_pins[name]) \
            + reference[golden.end():]

    reference += wrapper("proof_golden", module, part, set(), masked)
    text += "\n" + wrapper("proof_netlist", plain_name(name), part, tied, masked)
    reference_path.write_text(reference)
    (folder / "in" / "netlist.v").write_text(text)
    (folder / "dead.json").write_text(json.dumps({"masked outputs": sorted(masked), "tied inputs": sorted(tied),
                                                  "tied nets": ties}, indent=1) + "\n")

    write_job(args, folder)
    start = time.time()
    with open(folder / "equiv.out", "w") as out:
        status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=folder, stdout=out,
                                stderr=subprocess.STDOUT).returncode
    return status, time.time() - start, below, len(masked) + len(tied)


# ----------------------------------------------------------------------------
# All modules, parents first
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Prove a netlist with kept modules, one module at a time.")
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--file-list", required=True, type=pathlib.Path)
    parser.add_argument("--work", required=True, type=pathlib.Path)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--kept", nargs="*", default=[])
    parser.add_argument("--budget", type=int, default=5400)
    args = parser.parse_args()
    args.work = args.work.resolve()
    args.work.mkdir(parents=True, exist_ok=True)

    netlist = read_netlist(args.netlist, liberty_outputs(args.lib))
    sources = read_file_list(args.file_list.resolve())
    dead_inputs, dead_pins, problems = dead_ports(netlist)
    for problem in problems:
        print(problem, file=sys.stderr)
    failed = bool(problems)

    queue = [(args.top, args.top, dict(item.split("=", 1) for item in args.param))]
    seen = {args.top: queue[0][1:]}
    rows = []
    while queue:
        name, module, params = queue.pop(0)
        try:
            status, seconds, below, dead = prove(args, sources, netlist, name, module, params, dead_inputs, dead_pins)
        except ProofError as error:
            print(error, file=sys.stderr)
            rows.append((name, module, params, "refused", 0, 0))
            failed = True
            continue
        for cell, base, values in below:
            if cell in seen:
                if seen[cell] != (base, values):
                    print(f"{cell} stands for two parameter sets", file=sys.stderr)
                    failed = True
                continue
            seen[cell] = (base, values)
            queue.append((cell, base, values))
        result = {0: "proved", 1: "different", 2: "no answer"}.get(status, f"exit {status}")
        rows.append((name, module, params, result, seconds, dead))
        failed |= status != 0
        print(f"{plain_name(name):36s} {result:10s} {seconds:8.0f} s  {dead} dead port bits", flush=True)

    for name in sorted(set(netlist) - set(seen)):
        print(f"{name} is in the netlist but no proof reaches it", file=sys.stderr)
        failed = True

    summary = [{"netlist": name, "module": module, "parameters": params, "result": result,
                "seconds": round(seconds), "dead port bits": dead}
               for name, module, params, result, seconds, dead in rows]
    (args.work / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
