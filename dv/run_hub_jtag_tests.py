#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import importlib.util
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import cmb_hub_scan as hs  # noqa: E402
from run_all import judge, known_failures, summarize  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases", "hub")
PREFIXES = ("hub_jtag_", "hub_system_")

# bench: file list, top, defines
BENCHES = {
    "jtag": ("dv/tb/tb_hub_jtag.f", "tb_hub_jtag", []),
    "jtag_child": ("dv/tb/tb_hub_jtag.f", "tb_hub_jtag", ["+define+HUB_CHILD"]),
    "system": ("dv/tb/tb_hub_system.f", "tb_hub_system", []),
}

RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL.*)$", re.M)
VERILATOR_ERROR = re.compile(r"^\[\d+\] %Error: (.*)$", re.M)


def parse_args():
    parser = argparse.ArgumentParser(description="Run the hub's JTAG and system cases.")
    parser.add_argument("tests", nargs="*", help="case names (default: all)")
    parser.add_argument("--sim", choices=("sim", "verilator"), default="sim",
                        help="sim: the simulator of record, verilator: Verilator")
    parser.add_argument("--sim-cmd", default="",
                        help="command template of the simulator of record, with {filelist}, "
                             "{top}, {seed} and {plusargs} (default: SIM_TB of tools/flow.mk)")
    parser.add_argument("--verilator", default="verilator", help="Verilator command")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "hub_jtag"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds a test")
    parser.add_argument("--seed", type=int, default=1, help="simulator seed")
    return parser.parse_args()


def flow_template():
    """SIM_TB of the make include, so that this script names no tool."""
    cmd = ["make", "-s", "-f", os.path.join(ROOT, "tools", "flow.mk"), "--eval",
           "print-sim-tb: ; @echo '$(SIM_TB)'", "print-sim-tb"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip():
        return ""
    return result.stdout.strip() + " {plusargs}"


def case_names(selected):
    names = sorted(os.path.basename(p)[:-3] for p in glob.glob(os.path.join(CASES, "*.py"))
                   if os.path.basename(p).startswith(PREFIXES))
    if not selected:
        return names
    missing = [n for n in selected if n not in names]
    if missing:
        sys.exit(f"unknown tests: {' '.join(missing)}")
    return selected


class Case:
    def __init__(self, name, bench, max_cycles, plusargs):
        self.name = name
        self.bench = bench
        self.max_cycles = max_cycles
        self.plusargs = plusargs


def generate(name, out):
    path = os.path.join(CASES, name + ".py")
    spec = importlib.util.spec_from_file_location("hub_case_" + name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    bench = getattr(module, "BENCH", "jtag")
    if bench not in BENCHES:
        raise hs.ModelError(f"unknown bench {bench}")
    if hasattr(module, "session"):
        session = module.session(name)
    else:
        session = hs.jtag_bench(child=bench == "jtag_child", name=name)
    session.trst(1)
    module.build(session)
    session.write(os.path.join(out, name + ".vec"))
    return Case(name, bench, getattr(module, "MAX_CYCLES", 20 * session.count + 1000),
                list(getattr(module, "PLUSARGS", [])))


def verilator_build(args, bench):
    filelist, top, defines = BENCHES[bench]
    out = os.path.join(args.build, "vl_" + bench)
    log = os.path.join(args.build, f"vl_{bench}.build.log")
    cmd = shlex.split(args.verilator) + [
        "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-initial", "unique", "--x-assign", "unique", "-O2", "-j", str(args.jobs),
        "-Mdir", out, "-o", "vtb", "-f", filelist, "--top", top] + defines
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return None, f"Verilator build failed, see {log}"
    return os.path.join(out, "vtb"), None


def run_one(args, case, binaries):
    filelist, top, defines = BENCHES[case.bench]
    plusargs = [f"+test={case.name}", f"+stim={os.path.join(args.build, case.name + '.vec')}",
                f"+max_cycles={case.max_cycles}"] + case.plusargs
    if args.sim == "verilator":
        cmd = [binaries[case.bench]] + plusargs + [
            f"+verilator+seed+{args.seed}", "+verilator+error+limit+100",
            "+verilator+rand+reset+2"]
    else:
        cmd = shlex.split(args.sim_cmd.format(filelist=filelist, top=top, seed=args.seed,
                                              plusargs=" ".join(plusargs))) + defines
        if "{plusargs}" not in args.sim_cmd:
            cmd += plusargs
    log = os.path.join(args.build, f"{case.name}.{args.sim}.log")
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
    if code is None:
        return case.name, f"FAIL: timeout after {args.timeout} s", took
    if not found:
        return case.name, f"FAIL: no result line (exit {code}), see {log}", took
    verdict = found[-1][1]
    if verdict == "PASS" and code != 0:
        verdict = f"FAIL: exit {code} after PASS, see {log}"
    assertion = VERILATOR_ERROR.search(text) if args.sim == "verilator" else None
    if verdict == "PASS" and assertion:
        verdict = f"FAIL: {assertion.group(1).strip()}"
    if verdict != "PASS":
        errors = [line for line in text.splitlines() if line.startswith("ERROR")][:3]
        verdict += "".join("\n    " + line for line in errors)
    return case.name, verdict, took


def main():
    args = parse_args()
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    if args.sim == "sim" and not args.sim_cmd:
        args.sim_cmd = flow_template()
    known = known_failures()
    results, cases = [], []
    for name in case_names(args.tests):
        try:
            cases.append(generate(name, args.build))
        except Exception as error:  # a broken case fails, never passes
            results.append((name, f"FAIL: vectors not generated: {error!r}", 0.0))

    binaries = {}
    if args.sim == "verilator":
        for bench in sorted({c.bench for c in cases}):
            binary, error = verilator_build(args, bench)
            if error:
                results += [(c.name, "FAIL: " + error, 0.0) for c in cases if c.bench == bench]
                cases = [c for c in cases if c.bench != bench]
            binaries[bench] = binary
    elif not args.sim_cmd:
        results += [(c.name, "FAIL: no simulator command", 0.0) for c in cases]
        cases = []

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, verdict, took in pool.map(lambda c: run_one(args, c, binaries), cases):
            results.append((name, verdict, took))
            print("\n".join(judge(known, args.sim, name, verdict, took)[1]), flush=True)

    for name, verdict, _ in results:
        if verdict.startswith(("FAIL: vectors", "FAIL: Verilator", "FAIL: no simulator")):
            print("\n".join(judge(known, args.sim, name, verdict)[1]))
    return summarize(known, args.sim, results)


if __name__ == "__main__":
    sys.exit(main())
