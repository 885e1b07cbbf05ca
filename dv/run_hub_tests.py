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

import cmb_hub_stim  # noqa: E402
from run_all import judge, known_failures, summarize  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases", "hub")
TOP = "tb_hub_top"
DEFINES = {"default": [], "small": ["+define+HUB_SMALL"]}
RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL.*)$", re.M)
MEASURE = re.compile(r"^MEASURE \S+ \S+ \S+$", re.M)
VERILATOR_ERROR = re.compile(r"^\[\d+\] %Error: (.*)$", re.M)


def parse_args():
    parser = argparse.ArgumentParser(description="Run the hub top-level tests.")
    parser.add_argument("tests", nargs="*", help="case names (default: all)")
    parser.add_argument("--sim", choices=("sim", "verilator"), default="sim",
                        help="sim: the simulator of record, verilator: Verilator")
    parser.add_argument("--sim-cmd", default="",
                        help="command template of the simulator of record, with {filelist}, "
                             "{top}, {seed} and {plusargs}")
    parser.add_argument("--sim-random", default="",
                        help="options of a random two-state start, with {seed} and {module}")
    parser.add_argument("--verilator", default="verilator", help="Verilator command")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "hub"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds a test")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only: line, branch and cover-point data, one file a test")
    parser.add_argument("--plusargs", default="", help="extra plusargs of every run")
    parser.add_argument("--seed", type=int, default=None,
                        help="simulator seed of every case instead of its own")
    return parser.parse_args()


def case_names(selected):
    # the JTAG and system cases are vector cases of their own runner
    names = sorted(os.path.basename(p)[:-3] for p in glob.glob(os.path.join(CASES, "*.py"))
                   if not os.path.basename(p).startswith(("hub_jtag_", "hub_system_")))
    if not selected:
        return names
    missing = [n for n in selected if n not in names]
    if missing:
        sys.exit(f"unknown tests: {' '.join(missing)}")
    return selected


def build_key(test):
    return f"{test.options['bench']}_{test.options['cfg']}"


def verilator_build(args, key, jobs):
    bench, cfg = key.split("_", 1)
    out = os.path.join(args.build, "vl_" + key)
    binary = os.path.join(out, "vtb")
    log = os.path.join(args.build, f"vl_{key}.build.log")
    cmd = shlex.split(args.verilator) + [
        "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-initial", "unique", "--x-assign", "unique", "-O2", "-j", str(jobs),
        "-Mdir", out, "-o", "vtb", "-f", cmb_hub_stim.BENCHES[bench], "--top", TOP] + DEFINES[cfg]
    if args.coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return None, f"Verilator build failed, see {log}"
    return binary, None


def run_one(args, test, binaries):
    name = test.name
    cfg = test.options["cfg"]
    filelist = cmb_hub_stim.BENCHES[test.options["bench"]]
    stim = os.path.join(args.build, name + ".stim")
    seed = test.options["seed"] if args.seed is None else args.seed
    plusargs = [f"+test={name}", f"+stim={stim}", f"+max_cycles={test.options['max_cycles']}"]
    plusargs += shlex.split(args.plusargs)
    if args.sim == "verilator":
        cmd = [binaries[build_key(test)]] + plusargs + [f"+verilator+seed+{seed}",
                                             "+verilator+error+limit+100",
                                             "+verilator+rand+reset+2"]
        if args.coverage:
            cmd.append(f"+verilator+coverage+file+{os.path.join(args.build, name + '.cov.dat')}")
    else:
        if not args.sim_cmd:
            return name, "FAIL: no --sim-cmd given", 0.0, ""
        cmd = shlex.split(args.sim_cmd.format(filelist=filelist, top=TOP, seed=seed,
                                              plusargs=" ".join(plusargs))) + DEFINES[cfg]
        if test.options["random_init"]:
            if not args.sim_random:
                return name, "FAIL: no --sim-random given", 0.0, ""
            cmd += shlex.split(args.sim_random.format(seed=seed, module="cmb_hub_top"))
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
    with open(log, errors="replace") as handle:
        text = handle.read()
    found = RESULT.findall(text)
    figures = "\n".join(MEASURE.findall(text))
    if code is None:
        return name, f"FAIL: timeout after {args.timeout} s", took, figures
    if not found:
        return name, f"FAIL: no result line (exit {code}), see {log}", took, figures
    verdict = found[-1][1]
    if verdict == "PASS" and code != 0:
        verdict = f"FAIL: exit {code} after PASS, see {log}"
    # Verilator runs on past a failed assertion (error limit raised), so read its log
    assertion = VERILATOR_ERROR.search(text) if args.sim == "verilator" else None
    if verdict == "PASS" and assertion:
        verdict = f"FAIL: {assertion.group(1).strip()}"
    return name, verdict, took, figures


def main():
    args = parse_args()
    os.makedirs(args.build, exist_ok=True)
    known = known_failures()
    results = []
    tests = []
    for name in case_names(args.tests):
        try:
            tests.append(cmb_hub_stim.generate(os.path.join(CASES, name + ".py"), args.build))
        except Exception as error:  # a broken case fails, never passes
            results.append((name, f"FAIL: stimulus not generated: {error!r}", 0.0, ""))

    binaries = {}
    if args.sim == "verilator" and tests:
        keys = sorted({build_key(t) for t in tests})
        workers = max(1, min(len(keys), args.jobs))
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            built = dict(zip(keys, pool.map(
                lambda k: verilator_build(args, k, max(1, args.jobs // workers)), keys)))
        for key, (binary, error) in built.items():
            if error:
                for test in [t for t in tests if build_key(t) == key]:
                    results.append((test.name, "FAIL: " + error, 0.0, ""))
                tests = [t for t in tests if build_key(t) != key]
            binaries[key] = binary

    # longest first, so that the pool ends together
    tests.sort(key=lambda t: -t.options["max_cycles"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for outcome in pool.map(lambda t: run_one(args, t, binaries), tests):
            results.append(outcome)
            name, verdict, took = outcome[:3]
            if outcome[3]:
                print(outcome[3], flush=True)
            print("\n".join(judge(known, args.sim, name, verdict, took)[1]), flush=True)

    for name, verdict, _, _ in results:
        if verdict.startswith("FAIL: stimulus") or verdict.startswith("FAIL: Verilator"):
            print("\n".join(judge(known, args.sim, name, verdict)[1]))
    return summarize(known, args.sim, results)


if __name__ == "__main__":
    sys.exit(main())
