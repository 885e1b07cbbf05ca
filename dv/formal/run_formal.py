#!/usr/bin/env python3
"""Run every SymbiYosys proof under dv/formal and report each task with its engine and depth."""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FORMAL = os.path.join(ROOT, "dv", "formal")
DEFAULT_DEPTH = 20


def sections(path):
    found = {}
    current = None
    with open(path) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            header = re.match(r"^\[(\w+)(?:\s+[^\]]*)?\]\s*$", line)
            if header:
                current = header.group(1)
                found.setdefault(current, [])
            elif current and line.strip() and not line.lstrip().startswith("#"):
                found[current].append(line.strip())
    return found


def for_task(lines, task, tasks):
    """Lines of a section that apply to one task, with their task prefixes removed."""
    kept = []
    for line in lines:
        prefix = re.match(r"^([~\w ]+):\s*(.*)$", line)
        names = prefix.group(1).split() if prefix else []
        if names and all(n.lstrip("~") in tasks for n in names):
            wanted = [n for n in names if not n.startswith("~")]
            unwanted = [n[1:] for n in names if n.startswith("~")]
            if (wanted and task not in wanted) or task in unwanted:
                continue
            line = prefix.group(2)
        kept.append(line)
    return kept


def jobs_of(path):
    parts = sections(path)
    tasks = [t for line in parts.get("tasks", []) for t in line.split(":")[0].split()]
    jobs = []
    for task in tasks or [None]:
        options = {}
        for line in for_task(parts.get("options", []), task, tasks):
            words = line.split()
            if len(words) >= 2:
                options[words[0]] = words[1]
        engines = for_task(parts.get("engines", []), task, tasks)
        mode = options.get("mode", "?")
        engine = "; ".join(engines) or "none"
        if mode == "prove" and any(e.startswith("abc pdr") for e in engines):
            depth = "unbounded"
        elif mode == "prove":
            depth = f"induction over {options.get('depth', DEFAULT_DEPTH)} steps"
        elif "skip" in options:
            # a skipped step is unrolled but not checked, so the checked range is what counts
            depth = f"bounded, steps {options['skip']} to {options.get('depth', DEFAULT_DEPTH)}"
        else:
            depth = f"bounded, {options.get('depth', DEFAULT_DEPTH)} steps"
        jobs.append({"path": path, "task": task, "mode": mode, "engine": engine, "depth": depth})
    return jobs


def label_of(job):
    folder = os.path.basename(os.path.dirname(job["path"]))
    name = os.path.splitext(os.path.basename(job["path"]))[0]
    return f"{folder}/{name}" + (f":{job['task']}" if job["task"] else "")


def run_job(job, build, timeout):
    folder = os.path.basename(os.path.dirname(job["path"]))
    name = os.path.splitext(os.path.basename(job["path"]))[0]
    label = label_of(job)
    workdir = os.path.join(build, f"{folder}_{name}" + (f"_{job['task']}" if job["task"] else ""))
    command = ["sby", "-f", "-d", workdir, os.path.basename(job["path"])]
    if job["task"]:
        command.append(job["task"])
    env = dict(os.environ)
    # abc can hang when TERM is unset and the temporary folder has a long path
    env["TMPDIR"] = "/tmp"
    log = workdir + ".log"
    start = time.time()
    try:
        with open(log, "w") as handle:
            code = subprocess.run(command, cwd=os.path.dirname(job["path"]), stdout=handle,
                                  stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, env=env,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return label, "TIMEOUT", time.time() - start, log
    except FileNotFoundError:
        return label, "ERROR (sby not found)", 0.0, log
    took = time.time() - start
    status = ""
    status_file = os.path.join(workdir, "status")
    if os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
            status = words[0] if words else ""
    if code == 0 and status == "PASS":
        return label, "PASS", took, log
    return label, status or f"ERROR (exit {code})", took, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds a task")
    parser.add_argument("--skip", nargs="*", default=[],
                        help="tasks to leave out, as printed (bridge/bridge:live)")
    parser.add_argument("proofs", nargs="*", help="sby files (default: dv/formal/*/*.sby)")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    paths = [os.path.abspath(p) for p in args.proofs] or sorted(glob.glob(os.path.join(FORMAL, "*", "*.sby")))
    if not paths:
        print("formal: no proof found")
        return 1
    jobs = [job for path in paths for job in jobs_of(path)]
    labels = [label_of(job) for job in jobs]
    for skipped in args.skip:
        if skipped not in labels:
            print(f"formal: no task {skipped}")
            return 1
        print(f"{skipped:34} left out on request")
    jobs = [job for job in jobs if label_of(job) not in args.skip]

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda j: run_job(j, build, args.timeout), jobs))

    print(f"{'proof':34} {'mode':6} {'engine':22} {'depth':26} {'result':10} {'s':>6}")
    passed = 0
    for job, (label, result, took, log) in zip(jobs, results):
        print(f"{label:34} {job['mode']:6} {job['engine']:22} {job['depth']:26} {result:10} {took:6.0f}")
        if result == "PASS":
            passed += 1
        else:
            print(f"  see {os.path.relpath(log, ROOT)}")
    print(f"formal: {passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
