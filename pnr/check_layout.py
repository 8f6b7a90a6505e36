#!/usr/bin/env python3
# ============================================================================
# check_layout.py : routing, DRC and corner slack of unit layouts
# ============================================================================
import argparse
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
CORNERS  = ("WC", "BC")
CHECKS   = ("setup", "hold")
COLUMNS  = ("unit", "size", "cells", "macros", "WC setup", "WC hold", "BC setup", "BC hold",
            "DRC", "opens", "minutes", "result")


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------
def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def corner_slacks(path):
    slacks = {}
    section = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text or text == "Group Slack" or re.fullmatch(r"Group\s+Slack", text) or re.fullmatch(r"-+", text):
            continue
        heading = re.fullmatch(r"corner (\S+) (setup|hold)", text)
        if heading:
            section = heading.groups()
            if section in slacks:
                raise ReportError(f"{path}:{number}: {section} reported twice")
            continue
        value = re.fullmatch(r"(\S+)\s+(-?\d+(?:\.\d+)?)", text)
        if value and section is not None:
            slack = float(value.group(2))
            slacks[section] = min(slack, slacks.get(section, slack))
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {text}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path} gives no {check} slack at {corner}")
    return slacks


def drc_count(path):
    text = read_text(path)
    lines = [line for line in text.splitlines() if line.strip()]
    if not lines:
        return 0
    count = sum(1 for line in lines if line.lstrip().lower().startswith("violation type"))
    return max(count, 1)


def wiring_faults(path):
    text = read_text(path).strip()
    match = re.fullmatch(r"wiring faults (\d+)", text)
    if not match:
        raise ReportError(f"{path}: unparsed line: {text}")
    return int(match.group(1))


def run_minutes(path):
    text = read_text(path).strip()
    match = re.fullmatch(r"seconds (\d+)", text)
    if not match:
        raise ReportError(f"{path}: unparsed line: {text}")
    return int(match.group(1)) / 60


# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
def check_unit(folder, unit):
    design = unit.split("-")[-1]
    reports = folder / "reports" / PLATFORM / design / "base"
    logs = folder / "logs" / PLATFORM / design / "base"
    row = {"unit": unit}
    problems = []

    def attempt(read, *args):
        try:
            return read(*args)
        except ReportError as error:
            problems.append(str(error))
            return None

    row["size"] = attempt(read_text, folder / "size.txt")
    row["size"] = row["size"].strip() if row["size"] else "?"

    route_json = logs / "5_2_route.json"
    final_json = logs / "6_report.json"
    route = attempt(read_metrics, route_json)
    final = attempt(read_metrics, final_json)
    if final is not None:
        row["cells"] = attempt(metric, final, final_json, "finish__design__instance__count__stdcell")
        row["macros"] = attempt(metric, final, final_json, "finish__design__instance__count__macros")
        for check in CHECKS:
            worst = attempt(metric, final, final_json, f"finish__timing__{check}__ws")
            if worst is not None and worst < 0:
                problems.append(f"{check} slack {worst:.1f} ps in the flow metrics")

    slacks = attempt(corner_slacks, reports / "6_corners.rpt") or {}
    for (corner, check), slack in slacks.items():
        row[f"{corner} {check}"] = f"{slack:.1f}"
        if slack < 0:
            problems.append(f"{check} slack {slack:.1f} ps at {corner}")

    drc = attempt(drc_count, reports / "5_route_drc.rpt")
    drc_metric = None if route is None else attempt(metric, route, route_json, "detailedroute__route__drc_errors")
    if drc is not None and drc_metric is not None:
        row["DRC"] = max(drc, drc_metric)
        if row["DRC"]:
            problems.append(f"{row['DRC']} router DRC violations")

    row["opens"] = attempt(wiring_faults, reports / "5_wiring.rpt")
    if row["opens"]:
        problems.append(f"{row['opens']} open or dangling wires")

    minutes = attempt(run_minutes, folder / "runtime.txt")
    if minutes is not None:
        row["minutes"] = f"{minutes:.1f}"
    return row, problems


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def print_table(rows):
    widths = {name: max(len(name), *(len(str(row.get(name) or "-")) for row in rows)) for name in COLUMNS}
    print("  ".join(name.ljust(widths[name]) for name in COLUMNS))
    print("  ".join("-" * widths[name] for name in COLUMNS))
    for row in rows:
        cells = [str(row.get(name) if row.get(name) is not None else "-") for name in COLUMNS]
        print("  ".join(cell.ljust(widths[name]) for cell, name in zip(cells, COLUMNS)))


def main():
    parser = argparse.ArgumentParser(description="Check unit layouts against the sign-off criteria.")
    parser.add_argument("--dir", required=True, type=pathlib.Path, help="folder holding one folder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    failures = []
    for unit in args.units:
        row, problems = check_unit(args.dir / unit, unit)
        row["result"] = "fail" if problems else "pass"
        rows.append(row)
        failures += [f"{unit}: {problem}" for problem in problems]

    print_table(rows)
    for failure in failures:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
