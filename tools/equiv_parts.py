#!/usr/bin/env python3
# ============================================================================
# equiv_parts.py : eqcheck proof of a hierarchical netlist, module by module
# ============================================================================
import argparse
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\w+)\s*#\((.*)\)\s*$", re.M)
BOX_PARAM = re.compile(r"\.(\w+)\((\d+)'s?h([0-9a-fA-F]+)\)")


class ProofError(Exception):
    pass


# ----------------------------------------------------------------------------
# Netlist and reference text
# ----------------------------------------------------------------------------
def split_modules(text):
    modules = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\(.*?^endmodule\b", text, re.M | re.S):
        modules[match.group(1)] = match.group(0)
    return modules


def instances(module_text):
    found = {}
    for cell, name in INSTANCE.findall(module_text):
        if cell in ("module", "input", "output", "inout", "wire", "reg", "assign"):
            continue
        found[name.lstrip("\\")] = cell
    return found


def box_notes(boxes_path):
    notes = {}
    for name, module, values in BOX_NOTE.findall(boxes_path.read_text()):
        params = {key: int(digits, 16) for key, _, digits in BOX_PARAM.findall(values)}
        notes[name] = (module, params)
    return notes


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


# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------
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


def write_job(args, folder, module, netlist_module):
    libs = ", ".join(f"'{os.path.abspath(lib)}'" for lib in args.lib)
    lines = [
        "input_paths:",
        "  - ['in/reference.v', 'in/reference.v.boxes']",
        "  - ['in/netlist.v', 'in/reference.v.boxes']",
        f"verilog_design1_top: '{module}'",
        f"verilog_design2_top: '{netlist_module}'",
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


def prove(args, sources, netlist, netlist_module, module, params):
    folder = args.work / netlist_module
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "in").mkdir(parents=True)
    write_reference(args, sources, module, params, folder)

    # Name each kept module below as the reference names its box
    reference = split_modules((folder / "in" / "reference.v").read_text())
    if module not in reference:
        raise ProofError(f"the reference of {module} has no module {module}")
    notes = box_notes(folder / "in" / "reference.v.boxes")
    boxes = instances(reference[module])
    text = netlist[netlist_module]
    renames, below = {}, []
    for name, cell in instances(text).items():
        if cell not in netlist:
            continue
        box = boxes.get(name)
        if box is None:
            raise ProofError(f"{netlist_module}: instance {name} of {cell} is not in the RTL")
        if renames.setdefault(cell, box) != box:
            raise ProofError(f"{netlist_module}: {cell} stands for two modules of the RTL")
        base, values = notes.get(box, (box, {}))
        below.append((cell, base, values))
    for cell, box in renames.items():
        text = re.sub(rf"^(\s*){re.escape(cell)}(\s)", rf"\g<1>{box}\g<2>", text, flags=re.M)
    (folder / "in" / "netlist.v").write_text(text + "\n")

    write_job(args, folder, module, netlist_module)
    start = time.time()
    with open(folder / "equiv.out", "w") as out:
        status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=folder, stdout=out,
                                stderr=subprocess.STDOUT).returncode
    seconds = time.time() - start
    return status, seconds, below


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
    parser.add_argument("--only", nargs="*", default=[], help="prove these netlist modules alone")
    args = parser.parse_args()
    args.work = args.work.resolve()
    args.work.mkdir(parents=True, exist_ok=True)

    netlist = split_modules(args.netlist.read_text())
    sources = read_file_list(args.file_list.resolve())
    top_params = dict(item.split("=", 1) for item in args.param)

    queue = [(args.top, args.top, top_params)]
    seen = {args.top: (args.top, top_params)}
    rows, failed = [], False
    while queue:
        netlist_module, module, params = queue.pop(0)
        try:
            status, seconds, below = prove(args, sources, netlist, netlist_module, module, params)
        except ProofError as error:
            print(error, file=sys.stderr)
            rows.append((netlist_module, module, params, "refused", 0))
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
        rows.append((netlist_module, module, params, result, seconds))
        failed |= status != 0
        print(f"{netlist_module:36s} {result:10s} {seconds:8.0f} s", flush=True)

    missing = sorted(set(netlist) - set(seen))
    for name in missing:
        print(f"{name} is in the netlist but no proof reaches it", file=sys.stderr)
    failed |= bool(missing)

    summary = [{"netlist": name, "module": module, "parameters": params, "result": result,
                "seconds": round(seconds)} for name, module, params, result, seconds in rows]
    (args.work / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
