#!/usr/bin/env python3
"""What each run of a whole coverage run adds beyond the runs that make coverage keeps."""

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "coverage"))
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from run_coverage import (LEFT_OUT, TOP_BENCH, plan_points, read_exclusions, read_left_out,  # noqa: E402
                          read_points, unit_of)
from run_tests import read_known  # noqa: E402


def passed(log):
    return log.exists() and re.search(r"^TEST PASSED\s*$", log.read_text(errors="replace"), re.M) is not None


def run_points(dat, exclusions, plan):
    """Lines, branches and plan cover points that one passing run hit."""
    lines, branches, unparsed = read_points([dat])
    if unparsed:
        raise SystemExit(f"{dat}: {len(unparsed)} unparsed lines, first: {unparsed[0]}")
    points = set()
    for (path, number), count in lines.items():
        if count and unit_of(path) and not excluded(path, number, exclusions):
            points.add(("line", path, number))
    for (path, number, name, other), count in branches.items():
        if count and unit_of(path) and not excluded(path, number, exclusions):
            points.add(("branch", path, number, name, other))
    for text in dat.with_suffix(".log").read_text(errors="replace").splitlines():
        match = re.match(r"^cover: (\w+) (\d+)$", text)
        if match and int(match.group(2)) > 0 and match.group(1) in plan:
            points.add(("cover", match.group(1)))
    return points


def excluded(path, number, exclusions):
    return any(fnmatch.fnmatch(path, pattern) and first <= number <= last for pattern, first, last in exclusions)


def describe(points):
    kinds = collections.Counter(point[0] for point in points)
    return f"{kinds['line']} lines, {kinds['branch']} branches, {kinds['cover']} cover points"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage_all"),
                        help="folder of a coverage run of every test (run_coverage.py --all)")
    parser.add_argument("--propose", type=float, default=None, metavar="SECONDS",
                        help="propose a new list: leave out, longest first, each run of at least SECONDS "
                             "that adds nothing beyond the runs still kept")
    parser.add_argument("--write", action="store_true", help="write the proposed list to left_out.txt")
    parser.add_argument("--table", action="store_true", help="print the list as a table for the verification plan")
    args = parser.parse_args()
    folder = pathlib.Path(args.build).resolve()

    # Read every passing run of the folder
    exclusions = read_exclusions(ROOT / "dv" / "coverage" / "exclusions.txt")
    plan = set(plan_points())
    runs = {}
    benches = {}
    for dat in sorted(folder.glob("*/*.dat")):
        if dat.name == "merged.dat" or not passed(dat.with_suffix(".log")):
            continue
        runs[dat.stem] = run_points(dat, exclusions, plan)
        benches[dat.stem] = dat.parent.name
        print(f"read {dat.parent.name}/{dat.name}: {describe(runs[dat.stem])}", flush=True)
    if not runs:
        raise SystemExit(f"no passing run in {folder}")
    seconds = {}
    durations = folder / "durations.txt"
    if durations.exists():
        for text in durations.read_text().splitlines():
            words = text.split()
            if len(words) == 2:
                seconds[words[0]] = float(words[1])
    everything = set().union(*runs.values())

    # Choose the runs to leave out, or take the committed list
    left_out = read_left_out(LEFT_OUT)
    if args.propose is not None:
        known = read_known(ROOT / "README.rst")
        hits = collections.Counter(point for points in runs.values() for point in points)
        left_out = {}
        for name in sorted(runs, key=lambda n: -seconds.get(n, 0.0)):
            if seconds.get(name, 0.0) < args.propose or name in known:
                continue
            if all(hits[point] >= 2 for point in runs[name]):
                for point in runs[name]:
                    hits[point] -= 1
                left_out[name] = (f"adds no line, branch or cover point beyond the kept runs "
                                  f"({describe(runs[name])}, {seconds.get(name, 0.0):.0f} s in coverage)")
    absent = sorted(set(left_out) - set(runs))
    if absent:
        raise SystemExit(f"no passing run in {folder} for: {', '.join(absent)}")
    kept = set().union(*(points for name, points in runs.items() if name not in left_out))

    # Show what each left-out run adds beyond the kept runs
    print(f"\n{'run left out':<36} {'bench':<24} {'seconds':>8}  adds beyond the kept runs")
    adding = 0
    for name in sorted(left_out, key=lambda n: -seconds.get(n, 0.0)):
        extra = runs[name] - kept
        adding += bool(extra)
        print(f"{name:<36} {benches[name]:<24} {seconds.get(name, 0.0):8.1f}  {describe(extra)}")
        for point in sorted(extra, key=str)[:10]:
            print(f"    {':'.join(str(part) for part in point[1:])} {point[0]}")
    saved = sum(seconds.get(name, 0.0) for name in left_out)
    total = sum(seconds.get(name, 0.0) for name in runs)
    dropped = sorted(set(benches.values()) - {benches[name] for name in runs if name not in left_out})
    print(f"\ncoverage_gain: {len(runs)} passing runs hit {describe(everything)}")
    print(f"coverage_gain: the {len(runs) - len(left_out)} kept runs hit {describe(kept)}")
    print(f"coverage_gain: {len(left_out)} runs left out, {saved:.0f} of {total:.0f} s of runs; "
          f"testbenches no longer built: {', '.join(dropped) or 'none'}")
    print(f"coverage_gain: {adding} left-out runs add coverage, {len(everything - kept)} points lost")
    if args.table:
        print("\n.. list-table::\n   :header-rows: 1\n   :widths: 30 14 56\n")
        print("   * - test\n     - coverage run\n     - what its run hits")
        for name in sorted(left_out, key=lambda n: -seconds.get(n, 0.0)):
            print(f"   * - ``{name}``\n     - {seconds.get(name, 0.0):.0f} s\n     - {describe(runs[name])}, "
                  f"each also hit by a kept run")
    if args.write:
        header = ("# Tests that make coverage does not run: test | reason. Written by dv/coverage/coverage_gain.py\n"
                  "# --propose from a coverage run of every test (make coverage-all); the verification plan\n"
                  "# lists the same tests in its section 'Runs left out of coverage'.\n")
        LEFT_OUT.write_text(header + "".join(f"{name} | {reason}\n" for name, reason in
                                             sorted(left_out.items(), key=lambda item: -seconds.get(item[0], 0.0))))
        print(f"coverage_gain: wrote {len(left_out)} names to {LEFT_OUT}")
    return 1 if adding or everything - kept else 0


if __name__ == "__main__":
    sys.exit(main())
