#!/usr/bin/env python3
"""Formal proofs and planted faults."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from run_tests import slot  # noqa: E402

TIMES = FORMAL / "times.txt"


def read_tasks(sby):
    tasks = []
    inside = False
    for line in sby.read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            inside = text == "[tasks]"
            continue
        if inside and text and not text.startswith("#"):
            tasks.append(text.split()[0])
    return tasks


def read_options(sby, task):
    options = {}
    inside = False
    for line in sby.read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            inside = text == "[options]"
            continue
        if not inside or not text:
            continue
        if ":" in text:
            tags, text = text.split(":", 1)
            if not set(tags.split()) & ({task} | set(task_tags(sby, task))):
                continue
        words = text.split()
        if len(words) >= 2:
            options[words[0]] = words[1]
    return options


def task_tags(sby, task):
    inside = False
    for line in sby.read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            inside = text == "[tasks]"
            continue
        words = text.split()
        if inside and words and words[0] == task:
            return words[1:]
    return []


def describe(sby, task):
    options = read_options(sby, task)
    mode = options.get("mode", "?")
    depth = options.get("depth", "20")
    engines = engine_text(sby, task)
    if mode == "prove" and "pdr" in engines:
        return "unbounded (pdr)"
    if mode == "prove":
        return f"k-induction, depth {depth}"
    if mode == "bmc":
        return f"bounded, depth {depth}"
    return f"cover, depth {depth}"


def engine_text(sby, task):
    inside = False
    found = []
    tags = {task} | set(task_tags(sby, task))
    for line in sby.read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            inside = text == "[engines]"
            continue
        if inside and text:
            if ":" in text:
                head, body = text.split(":", 1)
                if set(head.split()) & tags:
                    found.append(body.strip())
            else:
                found.append(text)
    return " ".join(found)


def job_size(sby, task):
    """Bytes of the job's sources times its depth, which ranks the jobs by their usual length."""
    size = 0
    inside = False
    for line in sby.read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            inside = text == "[files]"
            continue
        if inside and text and not text.startswith("#"):
            path = (sby.parent / text.split()[-1]).resolve()
            size += path.stat().st_size if path.exists() else 0
    return size * int(read_options(sby, task).get("depth", "20"))


def read_durations(path):
    durations = {}
    if path.exists():
        for text in path.read_text().splitlines():
            words = text.split("#", 1)[0].split()
            if len(words) == 3:
                durations[f"{words[0]} {words[1]}"] = float(words[2])
    return durations


def write_times(log):
    """Write the committed table of job times from the log of a whole run."""
    times = {}
    for text in pathlib.Path(log).read_text(errors="replace").splitlines():
        match = re.match(r"^(PASS|FAIL)\s+(proof|fault)\s+(\S+)\s.*?\s([0-9.]+) s(\s|$)", text)
        if match:
            times[f"{match.group(2)} {match.group(3)}"] = float(match.group(4))
    if not times:
        raise SystemExit(f"no job with its time in {log}")
    header = ("# Proof and planted-fault times in seconds, written by dv/formal/run_formal.py --times-from\n"
              "# from the log of a whole make formal run. They only set the order in which the jobs start.\n")
    TIMES.write_text(header + "".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(times.items())))
    print(f"formal: wrote {len(times)} times to {TIMES}")


def run_sby(sby, task, workdir, cwd, timeout):
    with slot():
        return run_sby_held(sby, task, workdir, cwd, timeout)


def run_sby_held(sby, task, workdir, cwd, timeout):
    start = time.time()
    workdir.parent.mkdir(parents=True, exist_ok=True)
    log = workdir.parent / (workdir.name + ".log")
    command = ["sby", "-f", "-d", str(workdir), str(sby), task]
    # Run the job in a process group of its own and end the whole group at the time-out,
    # because the solvers that it starts would otherwise keep running after it
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    text = log.read_text(errors="replace") if log.exists() else ""
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else ("TIMEOUT" if code is None else "ERROR")
    failed = re.findall(r"failed assertion \S+?\.(\S+) at", text)
    return {"status": status, "code": code, "failed": failed, "seconds": time.time() - start, "log": log}


def unit_of(kind, item):
    """The job file and task that a proof or a planted fault runs."""
    return item if kind == "proof" else (item["sby"], item["task"])


def run_proof(item, build, timeout):
    sby, task = item
    workdir = build / "proofs" / f"{sby.stem}_{task}"
    result = run_sby(sby, task, workdir, FORMAL, timeout)
    result["ok"] = result["status"] == "PASS" and result["code"] == 0
    return result


def read_faults(path):
    faults = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 7:
            raise SystemExit(f"{path}:{number}: expected 7 fields separated by ' | '")
        name, sby, task, rtl, prop, old, new = fields
        faults.append({"name": name, "sby": FORMAL / sby, "task": task, "rtl": rtl, "prop": prop,
                       "old": old, "new": new})
    return faults


def plant(fault, build):
    folder = build / "faults" / fault["name"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    source = (ROOT / fault["rtl"]).read_text()
    if source.count(fault["old"]) != 1:
        return None, f"old text found {source.count(fault['old'])} times in {fault['rtl']}"
    copy = folder / pathlib.Path(fault["rtl"]).name
    copy.write_text(source.replace(fault["old"], fault["new"]))

    # Point the copied job at the faulty file and keep only the named assertion
    lines = []
    section = ""
    for line in fault["sby"].read_text().splitlines():
        text = line.strip()
        if text.startswith("["):
            if section == "[script]":
                lines.insert(len(lines) - 1 if lines and not lines[-1].strip() else len(lines),
                             f"delete t:$check r:FLAVOR=assert %i n:*{fault['prop']} %d")
            section = text
            lines.append(line)
            continue
        if section == "[files]" and text:
            target = (FORMAL / text).resolve()
            if target == (ROOT / fault["rtl"]).resolve():
                lines.append(str(copy))
            else:
                lines.append(str(target))
            continue
        lines.append(line)
    job = folder / fault["sby"].name
    job.write_text("\n".join(lines) + "\n")
    return job, None


def run_fault(fault, build, timeout):
    job, problem = plant(fault, build)
    if job is None:
        return {"ok": False, "status": "NOT PLANTED", "detail": problem, "seconds": 0.0, "failed": []}
    result = run_sby(job, fault["task"], job.parent / "run", job.parent, timeout)
    # A run without a trace names no assertion, but the job keeps only the
    # named one, so its counterexample can only be for that assertion
    caught = result["status"] == "FAIL" and (any(name.endswith(fault["prop"]) for name in result["failed"]) or
                                              (not result["failed"] and "did not produce any traces" in
                                               result["log"].read_text(errors="replace")))
    result["ok"] = caught
    result["detail"] = ", ".join(result["failed"]) or ("counterexample, no trace" if caught else result["status"])
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--only", default="", help="run only jobs whose name contains this text")
    parser.add_argument("--no-faults", action="store_true")
    parser.add_argument("--no-proofs", action="store_true")
    parser.add_argument("--times-from", default="", help="write the table of job times from this log and stop")
    args = parser.parse_args()
    if args.times_from:
        write_times(args.times_from)
        return 0
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Collect the proof jobs, leaving the tasks that only the planted faults use
    proofs = [(sby, task) for sby in sorted(FORMAL.glob("*.sby")) for task in read_tasks(sby)
              if not task.startswith("faults")]
    proofs = [item for item in proofs if args.only in f"{item[0].stem}_{item[1]}" and not args.no_proofs]
    faults = [] if args.no_faults else read_faults(FORMAL / "faults.txt")
    faults = [fault for fault in faults if args.only in fault["name"] or args.only in fault["sby"].stem]
    print(f"formal: {len(proofs)} proof jobs and {len(faults)} planted faults, {args.jobs} at a time", flush=True)

    # Start the longest jobs first, by the last run's times, the committed table, or else by
    # size and depth. The workers then finish close together instead of one running a long
    # proof alone.
    durations_file = build / "durations.txt"
    durations = read_durations(TIMES)
    durations.update(read_durations(durations_file))
    work = [("proof", item, f"proof {item[0].stem}_{item[1]}") for item in proofs]
    work += [("fault", fault, f"fault {fault['name']}") for fault in faults]
    timed = [name for _, _, name in work if name in durations]
    seconds_per_unit = (sum(durations[name] for name in timed) /
                        max(1, sum(job_size(*unit_of(kind, item)) for kind, item, name in work if name in timed)))
    work.sort(key=lambda entry: -durations.get(entry[2], job_size(*unit_of(entry[0], entry[1])) * seconds_per_unit))
    print(f"formal: longest first, {len(timed)} of them by a measured time", flush=True)

    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for kind, item, name in work:
            task = run_proof if kind == "proof" else run_fault
            futures[pool.submit(task, item, build, args.timeout)] = (kind, item, name)
        for future in concurrent.futures.as_completed(futures):
            kind, item, name = futures[future]
            result = future.result()
            if result["seconds"] > 0:
                durations[name] = result["seconds"]
            word = "PASS" if result["ok"] else "FAIL"
            passed += result["ok"]
            failed += not result["ok"]
            if kind == "proof":
                sby, task = item
                extra = "" if result["ok"] else f" ({result['status']}; {', '.join(result['failed'])}; {result['log']})"
                print(f"{word}  proof  {sby.stem + '_' + task:<28} {describe(sby, task):<26} {result['seconds']:7.1f} s"
                      f"{extra}", flush=True)
            else:
                verdict = "caught by" if result["ok"] else "missed by"
                print(f"{word}  fault  {item['name']:<28} {verdict} {item['prop']} ({result['detail']}) "
                      f"{result['seconds']:7.1f} s", flush=True)
    durations_file.write_text("".join(f"{name} {seconds:.1f}\n" for name, seconds in sorted(durations.items())))

    print(f"formal: {passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
