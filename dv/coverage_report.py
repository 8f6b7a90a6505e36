# ============================================================================
# coverage_report.py : merged line, branch and cover point figures
# ============================================================================
import argparse
import collections
import fnmatch
import math
import pathlib
import re
import shlex
import subprocess
import sys

# Include files count as well, so that no function can hide in one
RTL_PATTERNS = ("rtl/vmd_*.v", "rtl/vmd_*.vh")
CODE_TYPES = ("line", "branch")
TOP_MISSED = 10
FUNCTION = re.compile(r"^\s*function\b")

Point = collections.namedtuple("Point", "file line column kind name span")


# ----------------------------------------------------------------------------
# Coverage database
# ----------------------------------------------------------------------------
def merge(folder, names):
    inputs = [folder / name / "coverage.dat" for name in names]
    missing = [str(path) for path in inputs if not path.is_file()]
    if missing:
        for path in missing:
            print(f"FAILED  no coverage data: {path}")
        return None
    merged = folder / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in inputs], check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(folder / "annotated"), "--annotate-min", "1", str(merged)],
        check=True,
        stdout=subprocess.DEVNULL,
    )
    return merged


# A span lists line ranges such as 103-104,107
def span_lines(point):
    lines = []
    for part in point.span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit() and (last.isdigit() or not last):
            lines.extend(range(int(first), int(last or first) + 1))
    return lines or [point.line]


# Every instance and parameter set of a module adds to the one source point,
# so a line or branch counts as reached when any instance reached it.
def read_points(path, root):
    counts = collections.Counter()
    for text in path.read_text().splitlines():
        if not text.startswith("C '"):
            continue
        body, _, count = text[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        source = pathlib.Path(fields["f"])
        if source.is_absolute() and source.is_relative_to(root):
            source = source.relative_to(root)
        point = Point(
            source.as_posix(),
            int(fields["l"]),
            fields.get("n", ""),
            fields.get("t", ""),
            fields.get("o", ""),
            fields.get("S", ""),
        )
        counts[point] += int(count)
    return counts


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def read_exclusions(path):
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        words = shlex.split(text)
        if len(words) < 3:
            raise SystemExit(f"{path}:{number}: need a file, a source text and a reason")
        rules.append((f"{path}:{number}", words[0], words[1], " ".join(words[2:])))
    return rules


# Lines that a rule leaves out. A rule on a function header covers the whole
# function, because a function used only for parameters runs at elaboration
# and none of its points can be reached in simulation.
def excluded_lines(rule, text):
    lines = set()
    inside = False
    for number, source in enumerate(text, 1):
        if inside:
            lines.add(number)
            inside = "endfunction" not in source
        elif rule[2] in source:
            lines.add(number)
            inside = FUNCTION.search(source) is not None
    return lines


def read_sources(files, root):
    sources = {}
    for file in files:
        path = root / file
        sources[file] = path.read_text().splitlines() if path.is_file() else []
    return sources


def apply_exclusions(counts, rules, sources):
    dropped = {rule[0]: excluded_lines(rule, sources.get(rule[1], [])) for rule in rules}
    used = set()
    kept = collections.Counter()
    for point, count in counts.items():
        matched = [rule[0] for rule in rules if rule[1] == point.file and point.line in dropped[rule[0]]]
        used.update(matched)
        if not matched:
            kept[point] += count
    return kept, used


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def code_figures(counts):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed = []
    for point, count in counts.items():
        if point.kind not in CODE_TYPES:
            continue
        for line in span_lines(point):
            lines[point.file][line] = lines[point.file].get(line, False) or count > 0
        if point.kind == "branch":
            branches[point.file][0] += count > 0
            branches[point.file][1] += 1
            if not count:
                missed.append(point)
    return lines, branches, missed


# Percentages are cut, never rounded, so that a shown 90.0% always passes
def figure(hit, total):
    if not total:
        return f"{'-':>20}"
    return f"{hit:6}/{total:<6} {math.floor(1000 * hit / total) / 10:5.1f}%"


# Runs of uncovered lines, where lines without a point do not break a run
def missed_runs(lines):
    runs = []
    for file, marks in lines.items():
        run = []
        for line in sorted(marks):
            if not marks[line]:
                run.append(line)
            elif run:
                runs.append((file, run))
                run = []
        if run:
            runs.append((file, run))
    return runs


def source_text(sources, file, line):
    text = sources.get(file, [])
    return text[line - 1].strip() if 0 < line <= len(text) else ""


def report_code(lines, branches, missed, sources, minimum, folder):
    print(f"{'file':36} {'lines':>20} {'branches':>20}")
    totals = [0, 0, 0, 0]
    for file in sorted(lines):
        counts = (sum(lines[file].values()), len(lines[file])) + tuple(branches[file])
        totals = [total + count for total, count in zip(totals, counts)]
        print(f"{file:36} {figure(*counts[:2])} {figure(*counts[2:])}")
    line_hit, line_total, branch_hit, branch_total = totals
    print(f"{'total':36} {figure(line_hit, line_total)} {figure(branch_hit, branch_total)}")

    # Uncovered lines, largest runs first, then uncovered branches
    runs = sorted(missed_runs(lines), key=lambda item: (-len(item[1]), item[0], item[1][0]))
    with open(folder / "uncovered.txt", "w") as out:
        out.write("# uncovered lines\n")
        for file, run in runs:
            out.write(f"{file}:{run[0]}-{run[-1]}  {len(run):3} missed  {source_text(sources, file, run[0])}\n")
        out.write("\n# uncovered branches\n")
        for point in sorted(missed):
            out.write(f"{point.file}:{point.line}  {point.name}  {source_text(sources, point.file, point.line)}\n")
    print(f"largest uncovered runs of lines, all in {folder / 'uncovered.txt'}:")
    for file, run in runs[:TOP_MISSED]:
        print(f"  {file}:{run[0]}-{run[-1]}  {len(run):3} missed  {source_text(sources, file, run[0])}")

    passed = True
    for name, hit, total in (("line", line_hit, line_total), ("branch", branch_hit, branch_total)):
        if not total:
            print(f"FAILED  no {name} points in the RTL")
            passed = False
        elif hit * 100 < minimum * total:
            print(f"FAILED  {name} coverage {math.floor(1000 * hit / total) / 10}% is below {minimum}%")
            passed = False
    return passed


def report_covers(counts, sources):
    covers = collections.Counter()
    for point, count in counts.items():
        if point.kind == "user":
            covers[(point.file, point.line, point.name)] += count
    hit = sum(1 for count in covers.values() if count)
    print(f"cover points: {hit} of {len(covers)} reached")
    for (file, line, name), count in sorted(covers.items()):
        if not count:
            text = source_text(sources, file, line)
            print(f"FAILED  cover point never reached: {file}:{line}  {text}")
    return hit == len(covers)


# Files that Verilator read for any model
def compiled_files(folder, root):
    files = set()
    for depend in folder.glob("model_*/obj/Vtop__ver.d"):
        for word in depend.read_text().replace("\\\n", " ").split():
            path = pathlib.Path(word)
            if path.is_absolute() and path.is_relative_to(root):
                files.add(path.relative_to(root).as_posix())
    return files


def main():
    parser = argparse.ArgumentParser(description="Merge and sum up the coverage of cocotb test modules.")
    parser.add_argument("--dir", required=True, type=pathlib.Path, help="folder of the module folders")
    parser.add_argument("--root", required=True, type=pathlib.Path, help="repository root")
    parser.add_argument("--exclusions", required=True, type=pathlib.Path, help="exclusion list")
    parser.add_argument("--minimum", type=float, default=90.0, help="least line and branch coverage in percent")
    parser.add_argument("names", nargs="*", help="test modules")
    arguments = parser.parse_args()

    if not arguments.names:
        print("FAILED  no test modules listed")
        return 1
    merged = merge(arguments.dir, arguments.names)
    if merged is None:
        return 1
    root = arguments.root.resolve()
    counts = read_points(merged, root)
    rules = read_exclusions(arguments.exclusions)
    passed = True

    # RTL points, less the testbench, checkers and macro models
    design = {
        point: count
        for point, count in counts.items()
        if any(fnmatch.fnmatch(point.file, pattern) for pattern in RTL_PATTERNS)
    }
    covers = {point: count for point, count in counts.items() if point.kind == "user"}
    sources = read_sources({point.file for point in list(design) + list(covers)} | {rule[1] for rule in rules}, root)
    kept, used_design = apply_exclusions(design, rules, sources)
    kept_covers, used_covers = apply_exclusions(covers, rules, sources)
    for rule in rules:
        if rule[0] not in used_design | used_covers:
            print(f"FAILED  exclusion matches no point: {rule[0]}")
            passed = False

    # Every RTL file compiled, though a file of structure alone has no points
    lines, branches, missed = code_figures(kept)
    compiled = compiled_files(arguments.dir, root)
    for path in sorted(path for pattern in RTL_PATTERNS for path in root.glob(pattern)):
        file = path.relative_to(root).as_posix()
        if file not in compiled:
            print(f"FAILED  {file} is in no model")
            passed = False
        elif file not in lines:
            lines[file] = {}

    passed &= report_code(lines, branches, missed, sources, arguments.minimum, arguments.dir)
    passed &= report_covers(kept_covers, sources)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
