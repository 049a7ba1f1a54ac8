#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the sources and run its test.

A mutant counts as killed when its test fails in simulation (a check, an
assertion or the testbench's cycle watchdog). A mutant whose copy does not
build is reported as such and is no kill. Only units listed in
dv/mutants/ci_units.txt take part.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
from run_tests import TIMES, read_durations, read_known, read_tests, slot, test_command  # noqa: E402
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ROOT / "dv/mutants/ci_units.txt"
WAIVED = ROOT / "dv/mutants/waived.txt"
EQUIVALENT = ROOT / "dv/mutants/equivalent.txt"


def read_rows():
    lines = TABLE.read_text().splitlines()
    names = lines[0].split("\t")
    return [dict(zip(names, l.split("\t"))) for l in lines[1:] if l.strip()]


def read_list(path):
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split(None, 1)
        if words:
            entries[words[0]] = words[1].strip() if len(words) > 1 else ""
    return entries


def find_test(name):
    for test in read_tests(sorted((ROOT / "dv/tests").glob("*.tests"))):
        if test["name"] == name:
            return test
    return None


def group_tests(unit):
    """Tests of the unit's group, for finding a test that kills a survivor."""
    for line in (ROOT / "dv/mutants/unit_tests.txt").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 3 and words[0] == unit:
            return [t["name"] for t in read_tests([ROOT / "dv/tests" / f"{words[1]}.tests"])]
    return []


def mutated_text(row, path):
    """The file's text with the row's fault on its line, or None when the line is gone."""
    lines = path.read_text().splitlines(keepends=True)
    # Follow the line if edits above it moved it; it is gone only when its text is
    number = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.split("//", 1)[0].strip() == row["old"]]
    if not matches:
        return None
    number = min(matches, key=lambda i: abs(i - number))
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    return "".join(lines)


def prove_equivalent(row, build):
    """Prove a survivor equivalent with its miter job in dv/mutants/equiv; True only on PASS."""
    job = ROOT / "dv/mutants/equiv" / f"{row['id']}.sby"
    folder = build / f"{row['id']}_equiv"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    source = ROOT / row["file"]
    text = mutated_text(row, source)
    if text is None or not job.exists():
        return False, "no equivalence job" if text is not None else "the line is no longer in the file"
    module = source.stem
    if text.count(f"module {module} (") != 1:
        return False, f"module {module} not found once in {row['file']}"
    mutant = folder / f"{module}_mutant.v"
    mutant.write_text(text.replace(f"module {module} (", f"module {module}_mutant (", 1))

    # Point the job's file list at the sources and the renamed mutant
    lines = []
    section = ""
    for line in job.read_text().splitlines():
        if line.strip().startswith("["):
            section = line.strip()
        elif section == "[files]" and line.strip():
            line = str(mutant) if line.strip() == mutant.name else str((job.parent / line.strip()).resolve())
        lines.append(line)
    copied = folder / job.name
    copied.write_text("\n".join(lines) + "\n")
    log = folder / "sby.log"
    try:
        with slot(), open(log, "w") as handle:
            subprocess.run(["sby", "-f", "-d", str(folder / "run"), str(copied)], cwd=folder, stdout=handle,
                           stderr=subprocess.STDOUT, timeout=1800)
    except subprocess.TimeoutExpired:
        return False, f"equivalence proof timed out (log {log})"
    proved = "DONE (PASS, rc=0)" in log.read_text(errors="replace")
    return proved, f"{'proved' if proved else 'not proved'} equivalent by {job.name} (log {log})"


def run(row, build, equivalent=()):
    """Run one row's test on its mutated copy, and prove a listed survivor equivalent.

    Return the row, a verdict, a detail and the seconds of the test.
    """
    with slot():
        start = time.time()
        row, verdict, why = run_copy(row, build)
        seconds = time.time() - start
    # Prove outside the test's slot, because the proof takes a slot of its own
    if verdict == "survived" and row["id"] in equivalent:
        proved, why = prove_equivalent(row, build)
        verdict = "proved" if proved else "not proved"
    return row, verdict, why, seconds


def run_copy(row, build):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("__pycache__"))
    target = copy / row["file"]
    text = mutated_text(row, target)
    if text is None:
        return row, "gone", "the line is no longer in the file"
    target.write_text(text)

    test = find_test(row["test"])
    if not test:
        return row, "error", f"test {row['test']} is not registered"
    if "command" not in test:
        elaborate = os.environ.get("ELAB_SIM_CMD", "").split()
        if not elaborate:
            return row, "error", "no elaboration command (ELAB_SIM_CMD)"
        elaborate += ["-f", test["filelist"], "--top", test["top"]]
        with open(copy / "build.log", "w") as handle:
            if subprocess.run(elaborate, cwd=copy, stdout=handle, stderr=subprocess.STDOUT).returncode != 0:
                return row, "build", f"the copy did not build (log {copy / 'build.log'})"
    command, why = test_command(test)
    if command is None:
        return row, "error", why
    # Stop at the first error, since one error already kills the mutant
    if "command" not in test:
        command += shlex.split(os.environ.get("MUTANT_SIM_ARGS", ""))
    log = copy / "sim.log"
    try:
        with open(log, "w") as handle:
            code = subprocess.run(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=900).returncode
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock time-out, no kill"
    text = log.read_text(errors="replace")
    if code == 0 and "TEST PASSED" in text:
        return row, "survived", f"log {log}"
    # Keep only the log of a killed mutant, because each copy takes the space of a whole build
    for item in copy.iterdir():
        if item != log:
            shutil.rmtree(item) if item.is_dir() else item.unlink()
    return row, "killed", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--all-units", action="store_true", help="ignore ci_units.txt")
    parser.add_argument("--only", action="append", default=[], help="run only this row")
    parser.add_argument("--search", action="store_true",
                        help="for a survivor, try the other tests of its unit and print the first that kills")
    args = parser.parse_args()

    units = read_list(UNITS)
    waived = read_list(WAIVED)
    equivalent = read_list(EQUIVALENT)
    known = read_known(ROOT / "README.rst")
    rows = read_rows() if TABLE.exists() else []
    if not args.all_units:
        rows = [r for r in rows if r["unit"] in units]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    print(f"mutants: {len(rows)} rows of units {', '.join(sorted(units)) or 'none'}, {args.jobs} at a time",
          flush=True)

    # Start the rows whose tests run longest, by the table of test times
    times = read_durations(TIMES)
    tests = {t["name"]: f"{t['group']}/{t['name']}" for t in read_tests(sorted((ROOT / "dv/tests").glob("*.tests")))}
    rows.sort(key=lambda r: -times.get(tests.get(r["test"], ""), 0.0))

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, row, build, equivalent) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, why, seconds = future.result()
            label = f"{row['id']} {row['file']}:{row['line']} ({row['test']}, {seconds:.1f} s)"
            if verdict == "killed":
                passed += 1
                print(f"PASS  {label} killed", flush=True)
            elif verdict in ("proved", "not proved"):
                proved = verdict == "proved"
                passed += proved
                failed += not proved
                print(f"{'PASS' if proved else 'FAIL'}  {label} survived, {why}: {equivalent[row['id']]}",
                      flush=True)
            elif verdict == "survived" and row["id"] in waived:
                passed += 1
                print(f"PASS  {label} survived, waived: {waived[row['id']]}", flush=True)
            elif verdict == "survived" and row["id"] in known:
                known_failed += 1
                print(f"KNOWN {label} survived [{known[row['id']]}]", flush=True)
            else:
                failed += 1
                print(f"FAIL  {label} {verdict}: {why}", flush=True)
                if verdict == "survived" and args.search:
                    for name in group_tests(row["unit"]):
                        if name == row["test"]:
                            continue
                        trial = dict(row, test=name, id=f"{row['id']}-{name}")
                        if run(trial, build)[1] == "killed":
                            print(f"      {row['id']} is killed by {name}", flush=True)
                            break
                    else:
                        print(f"      {row['id']} survives every test of its unit", flush=True)
    print(f"mutants: {known_failed} survivors named in the known-issues list of README.rst")
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
