# ============================================================================
# job_times.py : wall and processor time of check jobs
# ============================================================================
import argparse
import pathlib
import sys

SHOWN = 8


# A job writes one line, "wall N cpu M", to a file named seconds in its own
# folder or to <job>.seconds beside it. A job's time holds the jobs below it,
# such as the test run inside a mutant's folder, so those are not counted.
def find_jobs(folders):
    jobs = []
    for folder in folders:
        if not folder.is_dir():
            continue
        for path in sorted(folder.rglob("seconds")) + sorted(folder.glob("*.seconds")):
            inner = path.parent if path.name == "seconds" else path.with_suffix("")
            above = inner.relative_to(folder).parents
            if any((folder / parent / "seconds").is_file() for parent in list(above)[:-1]):
                continue
            jobs.append((f"{folder.name}/{inner.relative_to(folder)}", path))
    return jobs


def read_times(path):
    words = path.read_text().split()
    values = dict(zip(words[::2], words[1::2]))
    return int(values["wall"]), int(values["cpu"])


def main():
    parser = argparse.ArgumentParser(description="Sum up the job times of a run.")
    parser.add_argument("folders", nargs="+", type=pathlib.Path, help="result folders of the jobs")
    parser.add_argument("--all", action="store_true", help="list every job, longest first")
    arguments = parser.parse_args()

    times = []
    status = 0
    for name, path in find_jobs(arguments.folders):
        try:
            wall, cpu = read_times(path)
        except (KeyError, ValueError) as error:
            print(f"{path}: unreadable job time ({error})")
            status = 1
            continue
        times.append((wall, cpu, name))
    times.sort(reverse=True)

    if arguments.all:
        for wall, cpu, name in times:
            print(f"{name:48} {wall:6} s wall {cpu:6} s cpu")
    shown = ", ".join(f"{name} {wall} s" for wall, _, name in times[:SHOWN])
    print(f"slowest jobs: {shown or 'none'}")
    print(
        f"{len(times)} jobs, {sum(t[0] for t in times)} s wall and "
        f"{sum(t[1] for t in times)} s processor time in all"
    )
    return status


if __name__ == "__main__":
    sys.exit(main())
