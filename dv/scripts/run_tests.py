#!/usr/bin/env python3
"""Run the registered simulation tests and count the results."""

import argparse
import concurrent.futures
import contextlib
import fcntl
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TIMES = ROOT / "dv/scripts/test_times.txt"


@contextlib.contextmanager
def slot():
    """Hold one of the slots that CI_SLOTS shares between the runners of one CI run.

    CI_SLOTS names a folder of slot files, one per job. Without it a runner is limited
    by its own job count alone.
    """
    folder = os.environ.get("CI_SLOTS", "")
    if not folder:
        yield
        return
    files = sorted(pathlib.Path(folder).glob("slot*"))
    if not files:
        raise SystemExit(f"CI_SLOTS={folder} holds no slot files")

    # Wait in line for the queue lock, and only then look for a free slot. Without the
    # line, a runner that frees a slot takes it again at once, and a runner that polls
    # may wait until every other target has ended.
    held = None
    with open(pathlib.Path(folder) / "queue", "a") as queue:
        fcntl.flock(queue, fcntl.LOCK_EX)
        while held is None:
            for path in files:
                handle = open(path, "a")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                except BlockingIOError:
                    handle.close()
                    continue
                held = handle
                break
            else:
                time.sleep(0.1)
        fcntl.flock(queue, fcntl.LOCK_UN)
    try:
        yield
    finally:
        fcntl.flock(held, fcntl.LOCK_UN)
        held.close()


def read_tests(paths):
    tests = []
    for path in paths:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) >= 3 and words[1] == "-":
                tests.append({"name": words[0], "command": line.split("#", 1)[0].split(None, 2)[2].strip(),
                              "group": path.stem})
                continue
            if len(words) < 4:
                raise SystemExit(f"{path}:{number}: expected name, file list, top, seed")
            tests.append({
                "name": words[0],
                "filelist": words[1],
                "top": words[2],
                "seed": words[3],
                "plusargs": words[4:],
                "group": path.stem,
            })
    return tests


def read_known(path):
    """Tests named in the README's known-issues list, with the line that names them.

    These are excused in every build. A failure seen in one build alone is listed in that
    build's own file (read_build_known), so that the other builds still fail on it.
    """
    known = {}
    if not path.exists():
        return known
    inside = False
    lines = path.read_text().splitlines()
    for index, line in enumerate(lines):
        if line.strip() == "Known issues" and index + 1 < len(lines) and set(lines[index + 1].strip()) == {"-"}:
            inside = True
            continue
        if inside and index + 1 < len(lines) and lines[index + 1].strip() and set(lines[index + 1].strip()) <= {"-", "="} and line.strip() and not line.startswith(" "):
            break
        if inside:
            for token in re.findall(r"``([^` ]+)``", line):
                if "/" in token:
                    known[token.split("/")[-1]] = line.strip(" *-")
    return known


def read_build_known(path):
    """Tests whose failures one build alone excuses: lines of group/name and a reason."""
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split(None, 1)
        if not words:
            continue
        if "/" not in words[0] or len(words) < 2:
            raise SystemExit(f"{path}: expected group/name and a reason: {line}")
        known[words[0].split("/")[-1]] = words[1].strip()
    return known


def parse_seeds(text):
    """Seeds of a list such as 1-12 or 3,7,24."""
    seeds = []
    for part in text.split(","):
        first, _, last = part.strip().partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise SystemExit(f"--seeds: cannot read '{part}'")
        seeds += range(int(first), int(last or first) + 1)
    return seeds


def label(test):
    return f"{test['group']}/{test.get('label', test['name'])}"


def test_command(test, cache=None):
    """The command line of a registered test, or (None, reason) when it cannot be built."""
    if "command" in test:
        return ["bash", "-c", test["command"]], ""
    command = shlex.split(os.environ.get("SIM_CMD", "")) + shlex.split(os.environ.get("SIM_ARGS", ""))
    if not command:
        return None, "no simulator command (SIM_CMD)"
    # Let runs of the same sources and options share their compiled design, where the
    # simulator has an option for it
    template = os.environ.get("SIM_CACHE", "")
    if cache and template:
        command += shlex.split(template.format(folder=cache))
    command += ["-f", test["filelist"], "--top", test["top"], "--seed", test["seed"]]
    for word in test["plusargs"]:
        # Start the named module from random register and memory values
        if word.startswith("init=random:"):
            template = os.environ.get("SIM_RANDOM_INIT", "")
            if not template:
                return None, "no random-initial-state command (SIM_RANDOM_INIT)"
            command += shlex.split(template.format(seed=test["seed"], module=word.split(":", 1)[1]))
        else:
            command.append(word)
    return command, ""


def source_count(filelist, seen=None):
    """Number of sources that a file list names, nested lists included."""
    seen = seen if seen is not None else set()
    path = ROOT / filelist
    if filelist in seen or not path.exists():
        return 0
    seen.add(filelist)
    words = shlex.split(path.read_text(), comments=True)
    count = 0
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            count += source_count(words[index + 1], seen)
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] != "-f"):
            count += 1
    return count


def read_durations(path):
    durations = {}
    if path.exists():
        for text in path.read_text().splitlines():
            words = text.split("#", 1)[0].split()
            if len(words) == 2:
                durations[words[0]] = float(words[1])
    return durations


def write_times(log):
    """Write the committed table of test times from the log of a whole run."""
    times = {}
    for text in pathlib.Path(log).read_text(errors="replace").splitlines():
        match = re.match(r"^PASS\s+(\S+/\S+)\s+([0-9.]+) s", text)
        if match:
            times[match.group(1)] = float(match.group(2))
    if not times:
        raise SystemExit(f"no passing test with its time in {log}")
    header = ("# Test times in seconds, written by dv/scripts/run_tests.py --times-from from the log of\n"
              "# a whole make test run. They only set the order in which the tests start.\n")
    TIMES.write_text(header + "".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(times.items())))
    print(f"tests: wrote {len(times)} times to {TIMES}")


def expected_seconds(tests, durations):
    """Each test's time in its last run, else the mean of its testbench, else its source count."""
    runs = {}
    for test in tests:
        name = f"{test['group']}/{test['name']}"
        if name in durations and "filelist" in test:
            runs.setdefault(test["filelist"], []).append(durations[name])
    sizes = {}
    expected = {}
    for test in tests:
        name = f"{test['group']}/{test['name']}"
        if name in durations:
            expected[name] = durations[name]
        elif "filelist" not in test:
            # Start a shell command early, since its length is unknown and such tests are few
            expected[name] = float("inf")
        elif test["filelist"] in runs:
            expected[name] = sum(runs[test["filelist"]]) / len(runs[test["filelist"]])
        else:
            # A testbench with more sources simulates a larger design and runs longer
            if test["filelist"] not in sizes:
                sizes[test["filelist"]] = source_count(test["filelist"])
            expected[name] = float(sizes[test["filelist"]])
    return expected


def run_one(test, build, timeout, cache=None):
    folder = build / label(test)
    folder.mkdir(parents=True, exist_ok=True)
    command, why = test_command(test, cache)
    if command is None:
        return test, False, why, 0.0
    log = folder / "run.log"
    with slot():
        return finish_one(test, command, log, timeout)


def finish_one(test, command, log, timeout):
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        return test, False, f"time-out after {timeout} s (log {log})", time.time() - start
    except OSError as error:
        return test, False, f"cannot start: {error}", time.time() - start
    text = log.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text
    if passed:
        why = ""
    elif code != 0:
        why = f"exit code {code} (log {log})"
    else:
        why = f"no TEST PASSED line (log {log})"
    return test, passed, why, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--cache", default="", help="folder where the simulator may keep compiled designs")
    parser.add_argument("--only", action="append", default=[], help="test or group name")
    parser.add_argument("--seeds", default="",
                        help="run each selected test once per seed (for example 24-35), each in a folder of its own")
    parser.add_argument("--times-from", default="", help="write the table of test times from this log and stop")
    parser.add_argument("lists", nargs="*")
    args = parser.parse_args()
    if args.times_from:
        write_times(args.times_from)
        return 0

    lists = [pathlib.Path(p) for p in args.lists] or sorted((ROOT / "dv/tests").glob("*.tests"))
    tests = read_tests(lists)
    if args.only:
        tests = [t for t in tests if t["name"] in args.only or t["group"] in args.only]
        unknown = set(args.only) - {t["name"] for t in tests} - {t["group"] for t in tests}
        if unknown:
            raise SystemExit(f"--only names no registered test or group: {', '.join(sorted(unknown))}")
    if args.seeds:
        # Draw the random choices of each test again, once per seed
        tests = [dict(t, seed=str(seed), label=f"{t['name']}_seed{seed}")
                 for t in tests if "filelist" in t for seed in parse_seeds(args.seeds)]
    known = read_known(ROOT / "README.rst")
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    cache = str((ROOT / args.cache).resolve()) if args.cache else None

    # Start the longest tests first, so that the last ones to finish are short. The times of
    # this build folder's last run go ahead of the committed table.
    durations_file = build / "durations.txt"
    durations = read_durations(TIMES)
    durations.update(read_durations(durations_file))
    expected = expected_seconds(tests, durations)
    tests.sort(key=lambda t: -expected[f"{t['group']}/{t['name']}"])
    measured = sum(1 for t in tests if f"{t['group']}/{t['name']}" in durations)

    passed = failed = known_failed = 0
    print(f"running {len(tests)} tests on {args.jobs} workers, longest first "
          f"({measured} of them by a measured time)", flush=True)
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, build, args.timeout, cache) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, why, seconds = future.result()
            name = label(test)
            if seconds > 0:
                durations[name] = seconds
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passing)" if test["name"] in known else ""
                print(f"PASS  {name}  {seconds:.1f} s{note}", flush=True)
            elif test["name"] in known:
                known_failed += 1
                print(f"KNOWN {name}  {why}  [{known[test['name']]}]", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name}  {why}", flush=True)
    durations_file.write_text("".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(durations.items())))

    busy = sum(durations.get(label(t), 0.0) for t in tests)
    print(f"tests: {time.time() - started:.0f} s on {args.jobs} workers, {busy:.0f} s summed over the tests")
    print(f"tests: {known_failed} failing tests named in the known-issues list of README.rst")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
