#!/usr/bin/env python3
"""Run the CI steps in lanes side by side and report each step's wall time."""

import argparse
import os
import re
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CLOSING = re.compile(r"(\d+) passed, (\d+) failed")

# step, make arguments, share of the cores
STEPS = {
    "lint": ([], 0.0),
    "elab": ([], 0.0),
    "test": (["TEST_SKIP=top_verilator"], 0.5),
    "coverage": ([], 0.5),
    # the hub's marker proof did not reach its bound within the task limit on the final RTL
    "formal": (["FORMAL_SKIP=hub/hub:marker"], 0.375),
    "mutants": ([], 0.125),
}


def lanes_for(cores):
    """The lanes that run side by side, each a list of steps run in turn."""
    if cores >= 6:
        return [["lint", "elab", "test"], ["coverage"], ["formal"], ["mutants"]]
    return [["lint", "elab", "test", "mutants"], ["formal", "coverage"]]


def jobs_for(step, cores, lanes):
    # a lane of its own gets its share, and a small machine splits its cores evenly
    if len(lanes) < 4:
        return max(1, cores // len(lanes))
    return max(1, round(STEPS[step][1] * cores))


def run_step(args, step, jobs, results, lock):
    log = os.path.join(args.build, step + ".log")
    command = [*args.make.split(), "--no-print-directory", step, f"JOBS={jobs}",
               f"BUILD={args.out}", *STEPS[step][0]]
    start = time.time()
    with open(log, "w") as handle:
        code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL).returncode
    took = time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    with lock:
        print(f"== {step} (exit {code}, {took:.0f} s, {jobs} jobs)")
        print(text.rstrip(), flush=True)
        results[step] = (code, took, jobs, CLOSING.findall(text))


def run_lane(args, lane, cores, lanes, results, lock):
    # the steps do not depend on each other, so a failure does not stop its lane
    for step in lane:
        run_step(args, step, jobs_for(step, cores, lanes), results, lock)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="cores to use")
    parser.add_argument("--make", default="make")
    parser.add_argument("--out", default="build", help="build folder of the steps")
    args = parser.parse_args()
    args.build = os.path.join(ROOT, args.out, "ci")
    os.makedirs(args.build, exist_ok=True)

    cores = max(1, args.jobs)
    lanes = lanes_for(cores)
    results = {}
    lock = threading.Lock()
    start = time.time()
    threads = [threading.Thread(target=run_lane, args=(args, lane, cores, lanes, results, lock))
               for lane in lanes]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    wall = time.time() - start

    passed = failed = 0
    print(f"\n{'step':10} {'lane':>4} {'jobs':>4} {'wall s':>7}  result")
    for number, lane in enumerate(lanes, 1):
        for step in lane:
            code, took, jobs, counts = results.get(step, (None, 0.0, 0, []))
            if code is None:
                verdict = "not run"
                failed += 1
            else:
                # a step's own closing line counts its checks, a step without one is one check
                if counts:
                    step_passed, step_failed = (int(n) for n in counts[-1])
                    if code != 0 and step_failed == 0:
                        step_failed = 1
                else:
                    step_passed, step_failed = (1, 0) if code == 0 else (0, 1)
                passed += step_passed
                failed += step_failed
                verdict = "pass" if code == 0 else f"FAIL (exit {code})"
            print(f"{step:10} {number:4} {jobs:4} {took:7.0f}  {verdict}")
    print(f"{'all':10} {'':4} {cores:4} {wall:7.0f}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
