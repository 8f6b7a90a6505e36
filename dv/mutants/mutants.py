# ============================================================================
# mutants.py : draw, apply and run one-line RTL faults
# ============================================================================
"""Planted faults for judging the testbench.

Every row of the table is a deliberate test bug: it is applied only to a copy
of rtl/ and never to the product.

draw   adds rows to the table: lines picked with shuf from control and
       datapath units, each given the first operator of OPERATORS that a
       seeded shuf picks among those that apply to it. With --since REV only
       the lines added or changed since that revision are drawn from.
follow moves the line number of a row whose text now stands on another line
       of its file. Where the text stands several times, the row keeps its
       rank among them at --base. A row whose text is gone stays as it is and
       fails.
test   applies one row to a copy of the tree and runs the row's test on it,
       the case named in the row alone first and the whole module only if
       that case passes.
prove  runs the equivalence job that verdicts.tsv names for one row marked
       equivalent, with the original tree as gold and the mutant as gate.
report sums up the results of test and prove for every row. A row that
       verdicts.tsv marks equivalent or waived has no test run.

test and prove write the result of a row to result in its folder, one job a
row, so that make runs them under its job limit.
"""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
VERDICTS = ROOT / "dv" / "mutants" / "verdicts.tsv"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
FIELDS = ["id", "kind", "file", "line", "old", "new", "test", "case"]
ACCOUNTED = ("equivalent", "waived")
MAX_WAIVED = 2
TIMEOUT_STATUSES = ("124", "137")

# Unit files, by kind, with the test that is meant to catch a fault there
CONTROL = {
    "vmd_list_builder_walk": "list_builder_walk",
    "vmd_list_builder_cells": "list_builder_walk",
    "vmd_list_builder_chunks": "list_builder_walk",
    "vmd_list_builder_pack": "list_builder_pack",
    "vmd_list_builder_excl": "list_builder_pack",
    "vmd_list_builder_out": "list_builder_pack",
    "vmd_regs": "regs",
    "vmd_desc_engine": "desc_engine",
    "vmd_dma": "dma",
    "vmd_list_streamer": "list_streamer",
    "vmd_jfifo": "list_streamer",
    "vmd_gather_sched": "gather_sched",
    "vmd_scatter": "scatter",
    "vmd_fifo": "prim_fifo",
    "vmd_rr_arb": "prim_arb",
    "vmd_spread": "top_spread",
    "vmd_spread_read": "top_spread",
    "vmd_spread_out": "top_spread",
}
DATAPATH = {
    "vmd_list_builder_filter": "list_builder_filter",
    "vmd_list_builder_lane": "list_builder_filter",
    "vmd_force_pipe": "force_pipe",
    "vmd_pipe": "force_pipe",
    "vmd_type_table": "force_pipe",
    "vmd_kernel_lane": "force_pipe",
    "vmd_accum_bank": "scatter",
    "vmd_halo_import": "halo_import",
    "vmd_reduce": "reduce",
    "vmd_atom_store": "atom_store",
    "vmd_spread_calc": "spread_calc",
    "vmd_spread_weights": "spread_calc",
    "vmd_spread_prod": "spread_calc",
    "vmd_spread_remainder": "spread_calc",
}

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r"(?<=\w|\)|\]) \+ (?=[\w(\{])", " - "),
    ("minus-to-plus", r"(?<=\w|\)|\]) - (?=[\w(\{])", " + "),
    ("lt-to-ge", r"(?<![<>=!]) < (?![<=])", " >= "),
    ("gt-to-le", r"(?<![<>=!-]) > (?![>=])", " <= "),
    ("ge-to-lt", r" >= ", " < "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<=[\w)\]]) & (?=[\w(~!])", " | "),
    ("bitor-to-bitand", r"(?<=[\w)\]]) \| (?=[\w(~!])", " & "),
]

SKIP = re.compile(
    r"^\s*(//|`|localparam|parameter|input|output|wire|reg|integer|genvar|module|endmodule|end\b|begin\b|else\s*$)"
)


def unit_of(path):
    """Kind and test of the longest unit prefix that names the file."""
    stem = Path(path).stem
    best = (0, None, None)
    for table, kind in ((CONTROL, "control"), (DATAPATH, "datapath")):
        for prefix, test in table.items():
            if (stem == prefix or stem.startswith(prefix + "_")) and len(prefix) > best[0]:
                best = (len(prefix), kind, test)
    return best[1], best[2]


def changed_lines(path, since):
    """Line numbers of a file that git shows as added or changed since a revision."""
    out = subprocess.run(
        ["git", "diff", "--unified=0", since, "--", str(path.relative_to(ROOT))],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.M):
        first = int(start)
        numbers.update(range(first, first + (int(count) if count else 1)))
    return numbers


def candidates(kind, since=None):
    rows = []
    for path in sorted((ROOT / "rtl").glob("vmd_*.v")):
        k, test = unit_of(path)
        if k != kind:
            continue
        allowed = changed_lines(path, since) if since else None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip():
                continue
            if allowed is not None and number not in allowed:
                continue
            code = text.split("//")[0]
            if any(re.search(p, code) for _, p, _ in OPERATORS):
                rows.append(f"{path.relative_to(ROOT)}:{number}:{test}")
    return rows


def shuf(items, count, seed):
    source = ROOT / "build" / "mutants" / f"seed-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + k * 104729) % 251 for k in range(1 << 16)))
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in out.stdout.splitlines() if line]


def read_table(path=TABLE):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def read_verdicts():
    verdicts = {row["id"]: row for row in read_table(VERDICTS)}
    for row in verdicts.values():
        if row["verdict"] not in ("killed",) + ACCOUNTED:
            sys.exit(f"{VERDICTS.name}: {row['id']} has no verdict of killed, equivalent or waived")
        if row["verdict"] in ACCOUNTED and not row["detail"]:
            sys.exit(f"{VERDICTS.name}: {row['id']} names no job or reason")
    return verdicts


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutate(text, operator_index):
    name, pattern, replacement = OPERATORS[operator_index]
    code, _, comment = text.partition("//")
    new_code, count = re.subn(pattern, replacement, code, count=1)
    if count == 0:
        return None
    return new_code + ("//" + comment if comment else "")


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        pool = [c for c in candidates(kind, args.since) if tuple(c.split(":")[:2]) not in taken]
        for pick in shuf(pool, count, args.seed + (0 if kind == "control" else 1)):
            file, line, test = pick.split(":")
            text = (ROOT / file).read_text().splitlines()[int(line) - 1]
            code = text.split("//")[0]
            usable = [k for k, (_, p, _) in enumerate(OPERATORS) if re.search(p, code)]
            order = shuf([str(k) for k in usable], len(usable), args.seed + int(line))
            new = mutate(text, int(order[0]))
            rows.append(
                {
                    "id": f"M{next_id:02d}",
                    "kind": kind,
                    "file": file,
                    "line": line,
                    "old": text.strip(),
                    "new": new.strip(),
                    "test": test,
                    "case": "",
                }
            )
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in the table")


def follow(args):
    rows = read_table()
    status = 0
    for row in rows:
        lines = [line.strip() for line in (ROOT / row["file"]).read_text().splitlines()]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        places = [k + 1 for k, text in enumerate(lines) if text == row["old"]]
        # A text that stands several times keeps its rank among them at the base revision
        if len(places) > 1:
            before = subprocess.run(
                ["git", "show", f"{args.base}:{row['file']}"], cwd=ROOT, capture_output=True, text=True, check=True
            ).stdout.splitlines()
            if number <= len(before) and before[number - 1].strip() == row["old"]:
                rank = sum(1 for text in before[: number - 1] if text.strip() == row["old"])
                same = sum(1 for text in before if text.strip() == row["old"])
                places = [places[rank]] if same == len(places) else places
        if len(places) == 1:
            print(f"{row['id']} {row['file']} line {number} -> {places[0]}")
            row["line"] = str(places[0])
        else:
            print(f"{row['id']} {row['file']} line {number}: text found {len(places)} times, row left as it is")
            status = 1
    write_table(rows)
    return status


def copy_tree(destination, row=None):
    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(ROOT, destination, ignore=shutil.ignore_patterns(".git", "build", "build-*"))
    if row is None:
        return True
    target = destination / row["file"]
    lines = target.read_text().splitlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    return True


# A simulation that a checker assertion stops leaves no results file. It
# kills only when the log shows that a test case was running and failed.
def stopped_in_test(log):
    try:
        text = log.read_text(errors="replace")
    except OSError:
        return False
    return "cocotb.regression" in text and " running " in text and (
        "[ProcAssertFail]" in text or re.search(r"cocotb\.regression\s+\S+ failed", text) is not None
    )


# Only a failed test case kills. A build error or a wall-clock time-out does
# not, while the testbench's own cycle watchdog fails its test case. The test
# runs under the module's own time limit and stops at its first failed case,
# which already decides the row.
def run_test(row, work, venv, folder, case_filter):
    result = subprocess.run(
        [
            "make",
            "--no-print-directory",
            "test-one",
            f"T={row['test']}",
            f"VENV={venv}",
            f"TEST_DIR={work}/{folder}",
        ]
        + case_filter,
        cwd=work / "tree",
        env=dict(os.environ, COCOTB_MAX_FAILURES="1"),
        capture_output=True,
        text=True,
    )
    (work / f"{folder}.log").write_text(result.stdout + result.stderr)
    results = work / folder / row["test"]
    status = (results / "status").read_text().strip() if (results / "status").exists() else None
    if status in TIMEOUT_STATUSES:
        return "timed out"
    try:
        cases = list(ElementTree.parse(results / "results.xml").getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError):
        return "killed" if stopped_in_test(results / "sim.log") else "no build"
    if not cases:
        return "no case run"
    failed = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
    return "killed" if status is not None and failed else "survived"


# The case named in the row, the one that killed it before, runs alone
# first. Only if it passes does the whole module run as before, so that the
# verdict is never decided by fewer cases than the module holds.
def test_one(row, work, venv):
    if not copy_tree(work / "tree", row):
        return "line gone"
    if row.get("case"):
        result = run_test(row, work, venv, "case", [f"TESTCASE={row['case']}"])
        if result != "survived":
            return result
    return run_test(row, work, venv, "test", [])


# eqy puts each of its runs in a process group of its own and ends them on
# SIGTERM, so it gets SIGTERM first and SIGKILL only if it is still there.
def stop(process):
    os.killpg(process.pid, signal.SIGTERM)
    try:
        return process.communicate(timeout=10)[0]
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        return process.communicate()[0]


# eqy gets no -j: its make takes slots from the job server it inherits, or
# runs one partition at a time.
def prove_one(row, job, work, timeout):
    work = work / "prove"
    copy_tree(work / "gold")
    if not copy_tree(work / "gate", row):
        return "line gone"
    try:
        process = subprocess.Popen(
            ["eqy", "-f", "-d", "work", str(EQUIV / f"{job}.eqy")],
            cwd=work,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            start_new_session=True,
        )
    except OSError as error:
        return f"not run ({error.strerror})"
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        (work / "eqy.log").write_text(stop(process))
        return "timed out"
    except BaseException:
        stop(process)
        raise
    (work / "eqy.log").write_text(output)
    return "proved" if process.returncode == 0 else f"not proved (status {process.returncode})"


def row_of(ident):
    rows = [r for r in read_table() if r["id"] == ident]
    if not rows:
        sys.exit(f"{TABLE.name}: no row {ident}")
    return rows[0]


def record(work, result):
    (work / "result").write_text(result + "\n")
    return 0


def test(args):
    work = args.work.resolve() / args.id
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    return record(work, test_one(row_of(args.id), work, args.venv.resolve()))


def prove(args):
    verdict = read_verdicts().get(args.id, {})
    if verdict.get("verdict") != "equivalent":
        sys.exit(f"{VERDICTS.name}: {args.id} is not marked equivalent")
    work = args.work.resolve() / args.id
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    return record(work, prove_one(row_of(args.id), verdict["detail"], work, args.timeout))


# A row passes when its test kills it, when it is marked equivalent and its
# proof passes, or when it is waived and no more than MAX_WAIVED rows are.
def report(args):
    verdicts = read_verdicts()
    waived = sum(1 for v in verdicts.values() if v["verdict"] == "waived")
    lines = []
    passed = 0
    rows = read_table()
    for row in rows:
        verdict = verdicts.get(row["id"], {})
        path = args.work / row["id"] / "result"
        result = path.read_text().strip() if path.is_file() else "not run"
        if verdict.get("verdict") == "equivalent":
            result = f"equivalent, {verdict['detail']} {result}"
            good = result.endswith(" proved")
        elif verdict.get("verdict") == "waived":
            result = f"waived ({verdict['detail']})"
            good = waived <= MAX_WAIVED
        else:
            good = result == "killed"
        passed += good
        lines.append(f"{row['id']} {row['kind']:8} {row['test']:16} {result}")
    if waived > MAX_WAIVED:
        lines.append(f"{waived} rows waived, more than {MAX_WAIVED}, so none counts")
    return summary(lines, passed, len(rows))


def summary(lines, passed, total):
    for line in lines:
        print(line)
    print(f"{passed} passed, {total - passed} failed")
    return 0 if passed == total else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--control", type=int, default=15)
    p_draw.add_argument("--datapath", type=int, default=15)
    p_draw.add_argument("--seed", type=int, default=2026)
    p_draw.add_argument("--since", default=None)
    p_follow = sub.add_parser("follow")
    p_follow.add_argument("--base", default="HEAD")
    default_work = ROOT / "build" / "mutants"
    p_test = sub.add_parser("test")
    p_test.add_argument("id")
    p_test.add_argument("--work", type=Path, default=default_work)
    p_test.add_argument("--venv", type=Path, default=ROOT / "build" / "venv")
    p_prove = sub.add_parser("prove")
    p_prove.add_argument("id")
    p_prove.add_argument("--work", type=Path, default=default_work)
    p_prove.add_argument("--timeout", type=int, default=900)
    p_report = sub.add_parser("report")
    p_report.add_argument("--work", type=Path, default=default_work)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    commands = {"follow": follow, "test": test, "prove": prove, "report": report}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
