#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import cmb_stim  # noqa: E402
from run_all import judge, known_failures, summarize  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")
FILELIST = os.path.join("dv", "tb", "tb_top.f")
RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL.*)$", re.M)
VERILATOR_ERROR = re.compile(r"^\[\d+\] %Error: (.*)$", re.M)


def parse_args():
    parser = argparse.ArgumentParser(description="Run the top-level tests.")
    parser.add_argument("tests", nargs="*", help="case names (default: all)")
    parser.add_argument("--sim", choices=("sim", "verilator"), default="sim",
                        help="sim: the simulator of record, verilator: Verilator")
    parser.add_argument("--sim-cmd", default="",
                        help="command template of the simulator of record, with {filelist}, "
                             "{top}, {seed} and {plusargs}")
    parser.add_argument("--sim-random", default="",
                        help="options of a random two-state start, with {seed} and {module}")
    parser.add_argument("--verilator", default="verilator", help="Verilator command")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tb"))
    parser.add_argument("--filelist", default=FILELIST, help="testbench file list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds a test")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only: line, branch and cover-point data, one file a test")
    return parser.parse_args()


def case_names(selected):
    names = sorted(os.path.basename(p)[:-3] for p in glob.glob(os.path.join(CASES, "*.py")))
    if not selected:
        return names
    missing = [n for n in selected if n not in names]
    if missing:
        sys.exit(f"unknown tests: {' '.join(missing)}")
    return selected


def verilator_build(args, small):
    variant = "small" if small else "default"
    out = os.path.join(args.build, "vl_" + variant)
    binary = os.path.join(out, "vtb_top")
    log = os.path.join(args.build, f"vl_{variant}.build.log")
    cmd = shlex.split(args.verilator) + [
        "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-initial", "unique", "--x-assign", "unique", "-O2", "-j", str(args.jobs),
        "-Mdir", out, "-o", "vtb_top", "-f", args.filelist, "--top", "tb_top"]
    if small:
        cmd.append("+define+CMB_SMALL")
    if args.coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return None, f"Verilator build failed, see {log}"
    return binary, None


def run_one(args, test, binaries):
    name = test.name
    stim = os.path.join(args.build, name + ".stim")
    seed = test.options["seed"]
    plusargs = [f"+test={name}", f"+stim={stim}"]
    if args.sim == "verilator":
        binary = binaries["small" if test.options["small"] else "default"]
        cmd = [binary] + plusargs + [f"+verilator+seed+{seed}", "+verilator+error+limit+100"]
        if test.options["random_init"]:
            cmd.append("+verilator+rand+reset+2")
        if args.coverage:
            cmd.append(f"+verilator+coverage+file+{os.path.join(args.build, name + '.cov.dat')}")
    else:
        if not args.sim_cmd:
            return name, "FAIL: no --sim-cmd given", 0.0
        extra = []
        if test.options["small"]:
            extra.append("+define+CMB_SMALL")
        if test.options["random_init"]:
            if not args.sim_random:
                return name, "FAIL: no --sim-random given", 0.0
            extra += shlex.split(args.sim_random.format(seed=seed, module="cmb_top"))
        cmd = shlex.split(args.sim_cmd.format(filelist=args.filelist, top="tb_top", seed=seed,
                                              plusargs=" ".join(plusargs))) + extra
        if "{plusargs}" not in args.sim_cmd:
            cmd += plusargs
    log = os.path.join(args.build, f"{name}.{args.sim}.log")
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = None
    took = time.time() - start
    with open(log) as handle:
        text = handle.read()
    found = RESULT.findall(text)
    if code is None:
        return name, f"FAIL: timeout after {args.timeout} s", took
    if not found:
        return name, f"FAIL: no result line (exit {code}), see {log}", took
    verdict = found[-1][1]
    if verdict == "PASS" and code != 0:
        verdict = f"FAIL: exit {code} after PASS, see {log}"
    # Verilator runs on past a failed assertion (error limit raised), so read its log
    assertion = VERILATOR_ERROR.search(text) if args.sim == "verilator" else None
    if verdict == "PASS" and assertion:
        verdict = f"FAIL: {assertion.group(1).strip()}"
    return name, verdict, took


def main():
    args = parse_args()
    os.makedirs(args.build, exist_ok=True)
    known = known_failures()
    results = []
    tests = []
    for name in case_names(args.tests):
        try:
            tests.append(cmb_stim.generate(os.path.join(CASES, name + ".py"), args.build))
        except Exception as error:  # a broken case fails, never passes
            results.append((name, f"FAIL: stimulus not generated: {error}", 0.0))

    # the longest cases start first, so that none of them is left alone at the end
    tests.sort(key=lambda test: not test.options["long"])

    binaries = {}
    if args.sim == "verilator" and tests:
        for small in sorted({t.options["small"] for t in tests}):
            binary, error = verilator_build(args, small)
            if error:
                for test in [t for t in tests if t.options["small"] == small]:
                    results.append((test.name, "FAIL: " + error, 0.0))
                tests = [t for t in tests if t.options["small"] != small]
            binaries["small" if small else "default"] = binary

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for outcome in pool.map(lambda t: run_one(args, t, binaries), tests):
            results.append(outcome)
            print("\n".join(judge(known, args.sim, *outcome)[1]), flush=True)

    for name, verdict, _ in results:
        if verdict.startswith("FAIL: stimulus") or verdict.startswith("FAIL: Verilator"):
            print("\n".join(judge(known, args.sim, name, verdict)[1]))
    return summarize(known, args.sim, results)


if __name__ == "__main__":
    sys.exit(main())
