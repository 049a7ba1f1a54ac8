#!/usr/bin/env python3
"""Run the registered simulation tests and count the results."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]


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
    """Tests named in the README's known-issues list, with the line that names them."""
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


def test_command(test):
    """The command line of a registered test, or (None, reason) when it cannot be built."""
    if "command" in test:
        return ["bash", "-c", test["command"]], ""
    command = shlex.split(os.environ.get("SIM_CMD", "")) + shlex.split(os.environ.get("SIM_ARGS", ""))
    if not command:
        return None, "no simulator command (SIM_CMD)"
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


def run_one(test, build, timeout):
    folder = build / test["group"] / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    command, why = test_command(test)
    if command is None:
        return test, False, why, 0.0
    log = folder / "run.log"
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
    parser.add_argument("--only", action="append", default=[], help="test or group name")
    parser.add_argument("lists", nargs="*")
    args = parser.parse_args()

    lists = [pathlib.Path(p) for p in args.lists] or sorted((ROOT / "dv/tests").glob("*.tests"))
    tests = read_tests(lists)
    if args.only:
        tests = [t for t in tests if t["name"] in args.only or t["group"] in args.only]
    known = read_known(ROOT / "README.rst")
    build = ROOT / args.build

    passed = failed = known_failed = 0
    print(f"running {len(tests)} tests on {args.jobs} workers", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, build, args.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, why, seconds = future.result()
            name = f"{test['group']}/{test['name']}"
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

    print(f"tests: {known_failed} failing tests named in the known-issues list of README.rst")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
