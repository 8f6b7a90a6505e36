#!/usr/bin/env python3
# ============================================================================
# synth_report.py : synthesis report check and summary
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

PATH_COUNT = 10

NUMBER = r"-?\d+(?:\.\d+)?"
STAMP = re.compile(r"#.*generated-by:.*")
RESULT_LINE = re.compile(rf"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) ({NUMBER}|none)(?: s| MB)?")
RESULT_NOTE = re.compile(r"slacks are by ideal clocks.*")
REPLICA = re.compile(r"\[\d+\](?=[./])")
CELL_PIN = re.compile(r"\$\w+/\w+$")
BIT = re.compile(r"\[\d+\]$")
ENDPOINT = re.compile(rf"Endpoint (\S+), slack ({NUMBER}), from (\S+)")
ESTIMATE = re.compile(rf"estimated slack ({NUMBER})")
KIND = re.compile(r"(register|macro) (\S+)")
MODULE_HEAD = re.compile(r"=== (.+) ===")
PORTS = re.compile(r"\d+ +- port(?: bit)?s")
CELL_TOTAL = re.compile(rf"(\d+) +({NUMBER}) cells")
CELL_USE = re.compile(rf"(\d+) +({NUMBER}) +(\S+)")
SUBMODULE_TOTAL = re.compile(r"(\d+) +- submodules")
SUBMODULE = re.compile(r"(\d+) +- +(\S+)")
CHIP_AREA = re.compile(rf"Chip area for (?:top )?module '\\?(.+)': ({NUMBER})")
SEQUENTIAL = re.compile(rf"of which used for sequential elements: ({NUMBER}) \(.*\)")


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------
def report_lines(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    lines = [line.strip() for line in path.read_text().splitlines()]
    lines = [line for line in lines if line and not STAMP.fullmatch(line)]
    if not lines:
        raise ReportError(f"{path}: empty")
    return path, lines


def unparsed(path, line):
    return ReportError(f"{path}: unparsed line: {line}")


def read_results(folder):
    path, lines = report_lines(folder, "results.rpt")
    results = {}
    for line in lines:
        match = RESULT_LINE.fullmatch(line)
        if match:
            results[match.group(1)] = match.group(2)
        elif not RESULT_NOTE.fullmatch(line):
            raise unparsed(path, line)
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in results:
            raise ReportError(f"{path}: no {key}")
    if results["worst slack"] == "none":
        raise ReportError(f"{path}: no path was timed")
    return results


def read_estimate(folder):
    path, lines = report_lines(folder, "estimate_slack.rpt")
    match = ESTIMATE.fullmatch(lines[0]) if len(lines) == 1 else None
    if not match:
        raise unparsed(path, lines[0])
    return float(match.group(1))


# Paths that differ only in the copy of a generated block (g_pipe[0] to
# g_pipe[15]) or in the bit of a register or port are shown once, with the
# index *, and the cell tag and pin of a register are left off.
def fold_copies(name):
    name = REPLICA.sub("[*]", name)
    name = CELL_PIN.sub("", name)
    return BIT.sub("[*]", name)


def read_endpoints(folder):
    path, lines = report_lines(folder, "endpoints.rpt")
    endpoints = {}
    for line in lines:
        match = ENDPOINT.fullmatch(line)
        if not match:
            raise unparsed(path, line)
        key = (fold_copies(match.group(3)), fold_copies(match.group(1)))
        slack = float(match.group(2))
        if key in endpoints:
            endpoints[key][1] += 1
        else:
            endpoints[key] = [slack, 1]
    paths = sorted((slack, copies, start, end) for (start, end), (slack, copies) in endpoints.items())
    return paths[:PATH_COUNT]


def read_kinds(folder):
    path, lines = report_lines(folder, "kinds.rpt")
    kinds = {}
    for line in lines:
        match = KIND.fullmatch(line)
        if not match:
            raise unparsed(path, line)
        kinds[match.group(2)] = match.group(1)
    return kinds


def read_cells(folder, kinds):
    path, lines = report_lines(folder, "cells.rpt")
    modules = {}
    current = None
    for line in lines:
        head = MODULE_HEAD.fullmatch(line)
        if head:
            current = {
                "cells": None,
                "area": None,
                "registers": 0,
                "macros": 0,
                "submodules": {},
            }
            modules[head.group(1)] = current
            continue
        if current is None:
            raise unparsed(path, line)
        if PORTS.fullmatch(line) or SEQUENTIAL.fullmatch(line):
            continue
        match = CELL_TOTAL.fullmatch(line)
        if match:
            current["cells"] = int(match.group(1))
            continue
        match = SUBMODULE_TOTAL.fullmatch(line)
        if match:
            continue
        match = SUBMODULE.fullmatch(line)
        if match:
            current["submodules"][match.group(2)] = int(match.group(1))
            continue
        match = CELL_USE.fullmatch(line)
        if match:
            kind = kinds.get(match.group(3))
            if kind == "register":
                current["registers"] += int(match.group(1))
            elif kind == "macro":
                current["macros"] += int(match.group(1))
            continue
        match = CHIP_AREA.fullmatch(line)
        if match:
            current["area"] = float(match.group(2))
            continue
        raise unparsed(path, line)

    for name, module in modules.items():
        if module["cells"] is None:
            raise ReportError(f"{path}: module {name} has no cell count")
        if module["area"] is None:
            raise ReportError(f"{path}: module {name} has no area")
    return modules


# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
def unit_rows(path, modules, results):
    parts = {name: module for name, module in modules.items() if name != "design hierarchy"}
    tops = [name for name in parts if not any(name in other["submodules"] for other in parts.values())]
    if len(tops) != 1:
        raise ReportError(f"{path}: cannot tell the top module among {sorted(tops)}")
    top = tops[0]

    rows = []
    for name, count in sorted(parts[top]["submodules"].items()):
        if name not in parts:
            raise ReportError(f"{path}: no section for module {name}")
        if parts[name]["submodules"]:
            raise ReportError(f"{path}: module {name} holds kept modules of its own")
        rows.append((name, count, parts[name]))
    own = dict(parts[top])
    rows.append((f"{top} (own cells)" if rows else top, 1, own))

    totals = {key: sum(count * module[key] for _, count, module in rows) for key in ("cells", "registers", "area")}
    if totals["cells"] != int(results["cells"]):
        raise ReportError(f"{path}: unit cells add up to {totals['cells']}, the design has {results['cells']}")
    if totals["registers"] != int(results["registers"]):
        raise ReportError(
            f"{path}: unit registers add up to {totals['registers']}, the design has {results['registers']}"
        )
    if abs(totals["area"] - float(results["area"])) > 1e-4 * float(results["area"]):
        raise ReportError(f"{path}: unit area adds up to {totals['area']:.1f}, the design has {results['area']}")
    return rows


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def read_units(folder):
    results = read_results(folder)
    modules = read_cells(folder, read_kinds(folder))
    return results, unit_rows(folder / "cells.rpt", modules, results)


def summarize(folder, units_folder=None):
    results, rows = read_units(folder)
    if units_folder is not None:
        _, rows = read_units(units_folder)
    summary = {
        "name": folder.name,
        "cells": int(results["cells"]),
        "registers": int(results["registers"]),
        "macros": sum(count * module["macros"] for _, count, module in rows),
        "area": float(results["area"]),
        "estimate": read_estimate(folder),
        "worst": float(results["worst slack"]),
        "tns": float(results["total negative slack"]),
        "endpoints": read_endpoints(folder),
        "units": rows,
        "units_from": units_folder.name if units_folder is not None else None,
    }
    return summary


def print_summary(summary, out):
    out.write(f"Design {summary['name']}\n\n")
    out.write(f"  {'cells':<36}{summary['cells']:>14,}\n")
    out.write(f"  {'registers':<36}{summary['registers']:>14,}\n")
    out.write(f"  {'macros':<36}{summary['macros']:>14,}\n")
    out.write(f"  {'area (um2)':<36}{summary['area']:>14,.1f}\n")
    out.write(f"  {'setup slack, layout estimate (ps)':<36}{summary['estimate']:>14.1f}\n")
    out.write(f"  {'WNS, ideal clock (ps)':<36}{summary['worst']:>14.1f}\n")
    out.write(f"  {'TNS, ideal clock (ps)':<36}{summary['tns']:>14.1f}\n\n")

    if summary["units_from"]:
        out.write(f"  Units as kept apart in {summary['units_from']}\n\n")
    out.write(f"  {'unit':<34}{'instances':>10}{'cells':>12}{'registers':>12}{'macros':>8}{'area (um2)':>14}\n")
    for name, count, module in summary["units"]:
        out.write(
            f"  {name:<34}{count:>10}{count * module['cells']:>12,}{count * module['registers']:>12,}"
            f"{count * module['macros']:>8,}{count * module['area']:>14,.1f}\n"
        )

    out.write(f"\n  {'slack (ps)':>10}{'endpoints':>11}  path\n")
    for slack, copies, start, end in summary["endpoints"]:
        out.write(f"  {slack:>10.1f}{copies:>11}  {start}\n  {'':>21}  -> {end}\n")
    out.write("\n")


# The layout estimate decides. The timing report is printed for its paths
# only, because it is taken before any repair and with wires by fan-out.
def failures(summary):
    found = []
    if summary["estimate"] < 0:
        found.append(f"{summary['name']}: setup slack by the layout estimate is {summary['estimate']:.1f} ps")
    return found


def main():
    parser = argparse.ArgumentParser(description="Check the synthesis reports and print a summary.")
    parser.add_argument("folders", nargs="+", type=Path, help="synthesis output folders")
    parser.add_argument(
        "--units", nargs="+", type=Path, default=[], help="for each folder, a run of the same design with its units kept apart"
    )
    args = parser.parse_args()
    if args.units and len(args.units) != len(args.folders):
        print("FAIL --units needs one folder for each synthesis folder")
        return 1

    problems = []
    for index, folder in enumerate(args.folders):
        try:
            summary = summarize(folder, args.units[index] if args.units else None)
        except ReportError as error:
            problems.append(str(error))
            continue
        with open(folder / "summary.txt", "w") as file:
            print_summary(summary, file)
        print_summary(summary, sys.stdout)
        problems.extend(failures(summary))

    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
