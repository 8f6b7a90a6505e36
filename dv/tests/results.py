# ============================================================================
# results.py : summary of cocotb results files
# ============================================================================
import argparse
import pathlib
import sys
import xml.etree.ElementTree as ElementTree

TIMEOUT_STATUSES = (124, 137)
KNOWN_FAILURES = pathlib.Path(__file__).with_name("known_failures.txt")


# Each line names a case as module.case and the Known Issues item that lists it
def read_known(path):
    known = {}
    if not path.is_file():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) != 2:
            raise SystemExit(f"{path}:{number}: expected a case and an item, got: {line}")
        known[words[0]] = words[1]
    return known


def read_status(folder):
    path = folder / "status"
    if not path.is_file():
        return None
    text = path.read_text().strip()
    return int(text) if text.isdigit() else None


def read_cases(path):
    cases = []
    root = ElementTree.parse(path).getroot()
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            cases.append((name, "failed", failure.get("message") or failure.tag))
        elif case.find("skipped") is not None:
            cases.append((name, "skipped", ""))
        else:
            cases.append((name, "passed", ""))
    return cases


def module_problem(folder, status, cases, filtered):
    if status is None:
        return "not run"
    if status in TIMEOUT_STATUSES:
        return f"timed out (status {status})"
    if not (folder / "results.xml").is_file():
        return f"no results file, simulator status {status}"
    if cases is None:
        return "results file unreadable"
    ran = [case for case in cases if case[1] != "skipped"]
    if not ran and not filtered:
        return "no test ran"
    failed = [case for case in cases if case[1] == "failed"]
    if status != 0 and not failed:
        return f"simulator status {status} with every test passing"
    return None


def summarize(test_dir, names, filtered, known):
    totals = {"passed": 0, "failed": 0, "skipped": 0}
    known_seen = []
    for name in names:
        folder = test_dir / name
        status = read_status(folder)
        cases = None
        results = folder / "results.xml"
        if results.is_file():
            try:
                cases = read_cases(results)
            except ElementTree.ParseError:
                cases = None

        # Tests of the module
        counts = {"passed": 0, "failed": 0, "skipped": 0}
        for case_name, outcome, message in cases or []:
            listed = known.get(f"{name}.{case_name.rsplit('.', 1)[-1]}")
            if listed and outcome == "failed":
                known_seen.append(case_name)
                print(f"KNOWN   {case_name} ({listed}): {message.splitlines()[0] if message else ''}")
                continue
            if listed and outcome == "passed":
                # A listed case that passes must leave the list and its item
                outcome = "failed"
                message = f"listed as known failure {listed} but passed"
            counts[outcome] += 1
            if outcome == "failed":
                print(f"FAILED  {case_name}: {message.splitlines()[0] if message else ''}")

        # Module as a whole
        problem = module_problem(folder, status, cases, filtered)
        if problem:
            counts["failed"] += 1
            print(f"FAILED  {name}: {problem}")

        for key in totals:
            totals[key] += counts[key]
        print(
            f"{name:24} {counts['passed']:4} passed {counts['failed']:4} failed "
            f"{counts['skipped']:4} skipped   {folder / 'sim.log'}"
        )

    if known_seen:
        print(f"{len(known_seen)} known failures, listed in {KNOWN_FAILURES.name} and the Known Issues")
    if not totals["passed"]:
        print("no test passed")
    print(f"{totals['passed']} passed, {totals['failed']} failed, {totals['skipped']} skipped")
    return totals


def main():
    parser = argparse.ArgumentParser(description="Sum up the results of cocotb test modules.")
    parser.add_argument("--dir", required=True, type=pathlib.Path, help="folder of the module folders")
    parser.add_argument("--filtered", action="store_true", help="a test filter was set")
    parser.add_argument("names", nargs="*", help="test modules")
    arguments = parser.parse_args()

    if not arguments.names:
        print("no test modules listed")
        print("0 passed, 1 failed, 0 skipped")
        return 1

    totals = summarize(arguments.dir, arguments.names, arguments.filtered, read_known(KNOWN_FAILURES))
    if totals["failed"] or not totals["passed"]:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
