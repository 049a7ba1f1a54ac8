#!/usr/bin/env python3
"""Line and branch coverage of the RTL."""

import argparse
import collections
import concurrent.futures
import fnmatch
import heapq
import itertools
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from run_tests import TIMES, read_build_known, read_durations, read_known, slot  # noqa: E402

TARGET = 90.0
TOP_BENCH = "tb_lgz_fec"
PLAN = ROOT / "doc" / "verification.rst"
RTL_LIST = ROOT / "rtl" / "lgz_fec.f"
LEFT_OUT = ROOT / "dv" / "coverage" / "left_out.txt"
LEFT_OUT_HEADING = "Runs left out of coverage"
IMPURE_LIST = ROOT / "dv" / "coverage" / "impure.txt"
IMPURE_CHECKED = ("rtl/", "dv/sva/")


def read_tests(names):
    tests = []
    for path in sorted((ROOT / "dv" / "tests").glob("*.tests")):
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) < 4 or words[1] == "-" or not words[1].startswith("dv/tb/"):
                continue
            if names and words[0] not in names:
                continue
            tests.append({"name": words[0], "filelist": words[1], "top": words[2], "seed": words[3],
                          "args": words[4:]})
    return tests


def read_left_out(path):
    """Tests that make coverage does not run, each with its reason."""
    entries = {}
    if not path.exists():
        return entries
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = [field.strip() for field in text.split(" | ")]
        if len(fields) != 2 or not fields[0] or not fields[1]:
            raise SystemExit(f"{path}:{number}: expected 'test | reason'")
        entries[fields[0]] = fields[1]
    return entries


def plan_left_out():
    """Test names of the plan's section on the runs left out of coverage, or None without it."""
    lines = PLAN.read_text().splitlines()
    for index, line in enumerate(lines[:-1]):
        if line.strip() == LEFT_OUT_HEADING and set(lines[index + 1].strip()) <= {"~", "-", "="}:
            names = set()
            for position in range(index + 2, len(lines)):
                text = lines[position]
                following = lines[position + 1].strip() if position + 1 < len(lines) else ""
                if text.strip() and len(following) >= 3 and set(following) <= {"~", "-", "=", "^"}:
                    break
                match = re.match(r"^\s+\* - ``(\w+)``", text)
                if match:
                    names.add(match.group(1))
            return names
    return None


def read_names(path):
    names = []
    for line in path.read_text().splitlines():
        word = line.split("#", 1)[0].strip()
        if word:
            names.append(word)
    return names


def flatten(filelist, seen=None):
    """Expand a file list into include folders, sources and C files."""
    seen = seen or set()
    incdirs = []
    sources = []
    cfiles = []
    if filelist in seen:
        return incdirs, sources, cfiles
    seen.add(filelist)
    words = shlex.split((ROOT / filelist).read_text(), comments=True)
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            more = flatten(words[index + 1], seen)
            incdirs += more[0]
            sources += more[1]
            cfiles += more[2]
            index += 2
            continue
        if word.startswith("+incdir+"):
            incdirs += [part for part in word[len("+incdir+"):].split("+") if part]
        elif word.endswith((".c", ".cc", ".cpp")):
            cfiles.append(word)
        else:
            sources.append(word)
        index += 1
    return incdirs, sources, cfiles


def read_exclusions(path):
    rules = []
    if not path.exists():
        return rules
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 3 or not fields[2]:
            raise SystemExit(f"{path}:{number}: expected 'file | line range | reason'")
        first, _, last = fields[1].partition("-")
        rules.append((fields[0], int(first), int(last or first)))
    return rules


def read_impure(path):
    """Reviewed functions that read module variables: (file, function) to reason."""
    entries = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = [field.strip() for field in text.split(" | ")]
        if len(fields) != 3 or not all(fields):
            raise SystemExit(f"{path}:{number}: expected 'file | function | reason'")
        entries[(fields[0], fields[1])] = fields[2]
    return entries


def unreviewed_impure(log_text, reviewed):
    """Functions of the RTL and checkers that Verilator flags as reading module variables
    out of line and that the reviewed list does not name."""
    found = set()
    for text in log_text.splitlines():
        if not text.startswith("%Warning-IMPURE:"):
            continue
        match = re.match(r"%Warning-IMPURE: ([^:\s]+):\d+:\d+: .*'([^']+)'\s*$", text)
        if not match:
            found.add(f"unparsed warning: {text[:120]}")
            continue
        path, name = match.group(1), match.group(2).rsplit(".", 1)[-1]
        if path.startswith(IMPURE_CHECKED) and (path, name) not in reviewed:
            found.add(f"{path}: {name}")
    return sorted(found)


def build(filelist, top, folder, threads, opt_fast, opt_slow):
    """Compile one testbench with coverage, C sources first with gcc."""
    folder.mkdir(parents=True, exist_ok=True)
    incdirs, sources, cfiles = flatten(filelist)
    objects = []
    for cfile in cfiles:
        obj = folder / (pathlib.Path(cfile).stem + ".o")
        command = ["gcc", "-O2", "-fPIC", "-c", str(ROOT / cfile), "-o", str(obj)]
        command += [f"-I{ROOT / d}" for d in incdirs] + [f"-I{ROOT / pathlib.Path(cfile).parent}"]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            return False, f"gcc failed on {cfile}: {result.stderr[-2000:]}"
        objects.append(str(obj))
    # Keep tasks and functions out of line. Inlined, the top-level test dispatcher becomes one
    # coroutine of about two million lines that the C++ compiler cannot build in memory. Out of
    # line, a function that reads a module variable is not ordered by that variable, so the
    # IMPURE warnings are kept and checked below for the RTL and the checkers.
    command = ["verilator", "--binary", "--coverage-line", "--coverage-user", "--assert", "--timing",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-Wno-MULTIDRIVEN", "-fno-inline-funcs", "-Wwarn-IMPURE", "--output-split", "5000",
               "--output-split-cfuncs", "500", "-j", str(threads), "--top-module", top,
               "-Mdir", str(folder / "obj"), "-o", "sim"]
    # Optimize the per-cycle code, and leave the code that runs once at construction unoptimized
    for variable, value in (("OPT_FAST", opt_fast), ("OPT_GLOBAL", opt_fast), ("OPT_SLOW", opt_slow)):
        command += ["-MAKEFLAGS", f"{variable}={value}"]
    command += [f"-I{d}" for d in incdirs] + sources + objects
    # Wait for the build with wait4, which also gives its CPU time on a shared machine
    start = time.time()
    with open(folder / "build.log", "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if process.returncode != 0:
        return False, (f"verilator exited {process.returncode} after {time.time() - start:.0f} s, "
                       f"see {folder / 'build.log'}")
    unreviewed = unreviewed_impure((folder / "build.log").read_text(errors="replace"), read_impure(IMPURE_LIST))
    if unreviewed:
        return False, (f"functions that read module variables, not in {IMPURE_LIST.relative_to(ROOT)}: "
                       + ", ".join(unreviewed))
    # Drop the generated C++ and objects, which take gigabytes, and keep the binary
    for item in (folder / "obj").iterdir():
        if item.name != "sim" and item.is_file():
            item.unlink()
    return True, f"built in {time.time() - start:.0f} s ({cpu:.0f} s of CPU, {threads} compile jobs)"


def run(test, folder, timeout):
    data = folder / f"{test['name']}.dat"
    log = folder / f"{test['name']}.log"
    args = []
    random_init = False
    for word in test["args"]:
        if word.startswith("init=random:"):
            random_init = True
        else:
            args.append(word)
    command = [str(folder / "obj" / "sim"), f"+verilator+seed+{test['seed']}",
               f"+verilator+rand+reset+{2 if random_init else 0}", f"+verilator+coverage+file+{data}"] + args
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = None
    text = log.read_text(errors="replace")
    passed = code == 0 and re.search(r"^TEST PASSED\s*$", text, re.M) is not None
    status = "PASS" if passed else ("TIMEOUT" if code is None else f"FAIL (exit {code})")

    # Keep only passing runs in the merge
    if not passed and data.exists():
        data.rename(data.with_suffix(".failed"))
    return passed, status, time.time() - start, data


def held(function, *args):
    """Call a build or run once it holds a slot of the CI run."""
    with slot():
        return function(*args)


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def expand(ranges):
    lines = []
    for part in ranges.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines += range(int(first), int(last or first) + 1)
    return lines


def read_points(paths):
    """Merge over runs and instances: a line or branch counts once it is hit anywhere."""
    lines = {}
    branches = {}
    unparsed = []
    for path in paths:
        for text in path.read_text(errors="replace").splitlines():
            match = re.match(r"C '(.*)' (\d+)$", text)
            if not match:
                if text.strip() and not text.startswith("# SystemC::Coverage"):
                    unparsed.append(f"{path.name}: {text[:120]}")
                continue
            fields = parse_point(match.group(1))
            count = int(match.group(2))
            name = fields.get("f", "")
            if fields.get("t") == "line":
                for number in expand(fields.get("S", fields.get("l", ""))):
                    lines[(name, number)] = lines.get((name, number), 0) + count
            elif fields.get("t") == "branch":
                key = (name, int(fields.get("l", "0")), fields.get("n", ""), fields.get("o", ""))
                branches[key] = branches.get(key, 0) + count
            elif fields.get("t") != "user":
                unparsed.append(f"{path.name}: point of type {fields.get('t')!r}")
    return lines, branches, unparsed


def plan_points():
    """Cover point names of the test plan's table, with ranges written as 'a_2 to a_13' expanded."""
    cells = []
    inside = False
    in_first_column = False
    for line in PLAN.read_text().splitlines():
        if line.strip() == "Cover points":
            inside = True
            continue
        if not inside:
            continue
        if re.match(r"^[A-Z][a-z ]+$", line.strip()) and not line.startswith(" "):
            break

        # Join the lines of each first-column cell, which may wrap
        match = re.match(r"^\s+\* - (``.*)$", line)
        if match:
            cells.append(match.group(1))
            in_first_column = True
        elif in_first_column and re.match(r"^\s+``", line):
            cells[-1] += " " + line.strip()
        else:
            in_first_column = False
    names = []
    for text in cells:
        for stem, low, high in re.findall(r"``(\w+?)_(\d+)`` to ``\w+?_(\d+)``", text):
            names += [f"{stem}_{n}" for n in range(int(low), int(high) + 1)]
        text = re.sub(r"``\w+?_\d+`` to ``\w+?_\d+``", "", text)
        names += re.findall(r"``(\w+)``", text)
    return names


def read_covers(logs):
    """Sum the 'cover: name count' lines of passing runs; return counts and unparsed lines."""
    counts = collections.Counter()
    unparsed = []
    for log in logs:
        for text in log.read_text(errors="replace").splitlines():
            if not text.startswith("cover:"):
                continue
            match = re.match(r"^cover: (\w+) (\d+)$", text)
            if match:
                counts[match.group(1)] += int(match.group(2))
            else:
                unparsed.append(f"{log.name}: {text[:120]}")
    return counts, unparsed


def rtl_files():
    """Verilog files of the shipped build."""
    return [source for source in flatten(str(RTL_LIST.relative_to(ROOT)))[1] if source.endswith((".v", ".sv"))]


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    if len(parts) >= 3 and parts[0] == "rtl":
        return parts[1]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--threads", type=int, default=2, help="compile jobs per unit testbench")
    parser.add_argument("--top-threads", type=int, default=4, help="compile jobs for the top-level testbench")
    parser.add_argument("--opt-fast", default="-O1", help="C++ optimization of the model's per-cycle code")
    parser.add_argument("--opt-slow", default="-O0", help="C++ optimization of the model's construction code")
    parser.add_argument("--tests", default="", help="file of test names to run instead of every test")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one run in seconds")
    parser.add_argument("--add", action="append", default=[], help="merge the passing runs of another coverage folder")
    parser.add_argument("--report-only", action="store_true", help="build and run nothing, only merge and report")
    parser.add_argument("--all", action="store_true", help="run the tests of dv/coverage/left_out.txt too")
    args = parser.parse_args()
    folder = pathlib.Path(args.build).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    started = time.time()

    # Misses named in the README's known-issues list, and failures of this build alone
    # named in its own list, are reported, not failed
    known = read_known(ROOT / "README.rst")
    known.update(read_build_known(ROOT / "dv/coverage/known.txt"))

    names = read_names(pathlib.Path(args.tests)) if args.tests else []
    tests = [] if args.report_only else read_tests(set(names))
    missing = sorted(set(names) - {test["name"] for test in tests})
    failures = 0
    for name in missing:
        print(f"FAIL  {name}: not registered", flush=True)
        failures += 1

    # Leave out the runs that the plan lists as adding no coverage. Every other registered
    # test runs, so a new test is measured until it is listed.
    left_out = read_left_out(LEFT_OUT)
    if not names and not args.all and not args.report_only:
        registered = {test["name"] for test in read_tests(set())}
        for name in sorted(set(left_out) - registered):
            print(f"FAIL  {name}: listed in {LEFT_OUT.relative_to(ROOT)} but not a registered testbench test",
                  flush=True)
            failures += 1
        listed = plan_left_out()
        if listed is None:
            print(f"FAIL  the verification plan has no section '{LEFT_OUT_HEADING}'", flush=True)
            failures += 1
        else:
            for name in sorted(set(left_out) ^ listed):
                where = "the plan" if name in listed else LEFT_OUT.relative_to(ROOT)
                print(f"FAIL  {name}: left out of coverage only by {where}", flush=True)
                failures += 1
        tests = [test for test in tests if test["name"] not in left_out]
        print(f"coverage: {len(left_out)} tests left out by {LEFT_OUT.relative_to(ROOT)}, "
              f"because their runs add no line, branch or cover point", flush=True)
    benches = sorted({(test["filelist"], test["top"]) for test in tests})
    print(f"coverage: {len(tests)} tests on {len(benches)} testbenches, {args.jobs} jobs", flush=True)

    # Build the top level first and start each testbench's tests as soon as it is built. Tests
    # go longest first by the times of the last run, so the long top-level runs start early.
    # Without a last run the simulation tests' table gives the order.
    durations_file = folder / "durations.txt"
    durations = {name.split("/", 1)[-1]: seconds for name, seconds in read_durations(TIMES).items()}
    if durations_file.exists():
        for text in durations_file.read_text().splitlines():
            words = text.split()
            if len(words) == 2:
                durations[words[0]] = float(words[1])
    ready = []
    order = itertools.count()
    for filelist, top in benches:
        bench = folder / (pathlib.Path(filelist).stem + "_" + top)
        weight = 1 if top == TOP_BENCH else 0
        heapq.heappush(ready, (-1e9 - weight, next(order), "build", (filelist, top, bench)))
    data = []
    seconds_of = {}
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        while ready or running:
            while ready and len(running) < max(1, args.jobs):
                _, _, kind, item = heapq.heappop(ready)
                if kind == "build":
                    filelist, top, bench = item
                    # Keep each build's compile jobs within the jobs given to the target
                    threads = min(args.top_threads if top == TOP_BENCH else args.threads, max(1, args.jobs))
                    running[pool.submit(held, build, filelist, top, bench, threads, args.opt_fast, args.opt_slow)] = (kind, item)
                else:
                    test, bench = item
                    running[pool.submit(held, run, test, bench, args.timeout)] = (kind, item)
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                kind, item = running.pop(future)
                if kind == "build":
                    filelist, top, bench = item
                    ok, detail = future.result()
                    print(f"{'PASS' if ok else 'FAIL'}  build {filelist} {top}: {detail}", flush=True)
                    for test in tests:
                        if (test["filelist"], test["top"]) != (filelist, top):
                            continue
                        if not ok:
                            print(f"FAIL  {test['name']}: testbench did not build", flush=True)
                            failures += 1
                            continue
                        guess = durations.get(test["name"], 1000.0 if top == TOP_BENCH else 100.0)
                        heapq.heappush(ready, (-guess, next(order), "test", (test, bench)))
                    if not ok:
                        failures += 1
                    continue
                test, bench = item
                passed, status, seconds, dat = future.result()
                seconds_of[test["name"]] = seconds
                label = "PASS" if passed else ("KNOWN" if test["name"] in known else "FAIL")
                print(f"{label:<5} {test['name']:<36} {status:<14} {seconds:7.1f} s", flush=True)
                failures += not passed and test["name"] not in known
                if dat.exists():
                    data.append(dat)
    durations.update(seconds_of)
    durations_file.write_text("".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(durations.items())))
    if tests:
        print(f"coverage: builds and runs took {time.time() - started:.0f} s", flush=True)

    # Merge the runs
    for extra in args.add:
        found = [dat for dat in sorted(pathlib.Path(extra).glob("*/*.dat"))
                 if re.search(r"^TEST PASSED\s*$", dat.with_suffix(".log").read_text(errors="replace"), re.M)]
        print(f"coverage: adding {len(found)} runs from {extra}", flush=True)
        data += found
    merged = folder / "merged.dat"
    if merged.exists():
        merged.unlink()
    if data:
        result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                                capture_output=True, text=True)
        if result.returncode != 0:
            print(f"FAIL  verilator_coverage merge: {result.stderr[-500:]}", flush=True)
            failures += 1
    if not merged.exists():
        print("FAIL  no coverage data", flush=True)
        print(f"coverage: {failures} failures")
        return 1

    # Count points per RTL file
    exclusions = read_exclusions(ROOT / "dv" / "coverage" / "exclusions.txt")
    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    misses = collections.defaultdict(list)
    lines, branches, unparsed = read_points([merged])
    points = [(key[0], key[1], "line", count) for key, count in lines.items()]
    points += [(key[0], key[1], "branch", count) for key, count in branches.items()]
    for path, line, kind, count in points:
        if unit_of(path) is None:
            continue
        if any(fnmatch.fnmatch(path, pattern) and first <= line <= last for pattern, first, last in exclusions):
            totals[path][4] += 1
            continue
        offset = 0 if kind == "line" else 2
        totals[path][offset + 1] += 1
        if count > 0:
            totals[path][offset] += 1
        else:
            misses[path].append((line, kind))

    top_passed = any(dat.parent.name.endswith(TOP_BENCH) for dat in data)
    report = folder / "report.txt"
    rows = ["file                                  lines hit/total     %    branches hit/total     %   excluded  target"]
    below = 0
    for path in sorted(set(totals) | set(rtl_files())):
        line_hit, line_all, branch_hit, branch_all, excluded = totals[path]
        # A file of instances and continuous assignments has no line or branch to count. A
        # passing top-level run elaborates every file of the shipped build, so only without
        # one is such a file unmeasured.
        if line_all + branch_all + excluded == 0:
            verdict = "none" if top_passed else ("known" if pathlib.Path(path).name in known else "below")
            below += verdict == "below"
            rows.append(f"{path:<37} {'no lines or branches':>43}    {verdict}")
            continue
        line_pct = 100.0 * line_hit / line_all if line_all else 100.0
        branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
        met = line_pct >= TARGET and branch_pct >= TARGET
        listed = not met and pathlib.Path(path).name in known
        below += not met and not listed
        verdict = "met" if met else ("known" if listed else "below")
        rows.append(f"{path:<37} {line_hit:6d}/{line_all:<6d} {line_pct:6.1f}   {branch_hit:6d}/{branch_all:<6d} "
                    f"{branch_pct:6.1f}   {excluded:6d}    {verdict}")
    line_hit = sum(t[0] for t in totals.values())
    line_all = sum(t[1] for t in totals.values())
    branch_hit = sum(t[2] for t in totals.values())
    branch_all = sum(t[3] for t in totals.values())
    rows.append(f"{'all RTL':<37} {line_hit:6d}/{line_all:<6d} {100.0 * line_hit / max(line_all, 1):6.1f}   "
                f"{branch_hit:6d}/{branch_all:<6d} {100.0 * branch_hit / max(branch_all, 1):6.1f}")
    table = len(rows)

    # Collect the test plan's cover points from the passing runs
    logs = [dat.with_suffix(".log") for dat in data]
    counts, cover_unparsed = read_covers(logs)
    unparsed += cover_unparsed
    missed_covers = 0
    if top_passed:
        rows.append("")
        rows.append("cover point                          hits")
        for name in plan_points():
            listed = counts[name] == 0 and name in known
            rows.append(f"{name:<36} {counts[name]:6d}{'' if counts[name] else ('   known' if listed else '   not hit')}")
            missed_covers += counts[name] == 0 and not listed
    else:
        print("FAIL  no top-level run passed, so the test plan's cover points cannot be counted", flush=True)
        failures += 1

    rows.append("")
    for path in sorted(misses):
        rows.append(f"missed in {path}:")
        rows += [f"  {path}:{line} {kind}" for line, kind in sorted(misses[path])]
    for text in unparsed:
        rows.append(f"unparsed: {text}")
    report.write_text("\n".join(rows) + "\n")
    print("\n".join(rows[:table]), flush=True)
    if missed_covers:
        print("coverage: cover points not hit: " + ", ".join(n for n in plan_points() if counts[n] == 0), flush=True)
    for text in unparsed[:20]:
        print(f"FAIL  unparsed line {text}", flush=True)
    print(f"coverage: missed points listed in {report}", flush=True)
    print(f"coverage: {failures} test or build failures, {below} files below {TARGET:.0f}%, "
          f"{missed_covers} cover points not hit, {len(unparsed)} unparsed lines", flush=True)
    passed = sum(1 for dat in data if dat.suffix == ".dat")
    failed = failures + below + missed_covers + len(unparsed)
    print(f"coverage: {passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
