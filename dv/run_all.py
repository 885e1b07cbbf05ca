#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
CLOSING = re.compile(r"(\d+) passed, (\d+) failed")
VERDICT = re.compile(r"^(PASS|FAIL) (\S+?)(?::| \(|$)")
# The hub's Verilator top-level runs are made by coverage, as the memory BIST's are, so the
# skip name of the latter leaves them out too.
SKIP_WITH = {"top verilator": ["hub verilator", "hub jtag verilator"]}


def known_failures():
    names = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    name, _, reason = line.partition(" ")
                    names[name] = reason.strip()
    return names


def suites(args):
    sim_tb = args.sim_tb
    build = args.build
    vl = args.verilator
    # the suites start side by side, and the top-level suite and the Verilator
    # builds (units, the JTAG harness over the whole block and the hub's benches)
    # run longest, so they take every job and the short suites a quarter each
    top_jobs = str(args.jobs)
    jobs = str(max(1, args.jobs // 4))
    return [
        ("units sim", [sys.executable, "dv/run_units.py", "--sim", "sim", "--sim-cmd", sim_tb,
                       "--build", f"{build}/units", "--jobs", jobs]),
        ("top sim", [sys.executable, "dv/run_tests.py", "--sim", "sim", "--sim-cmd",
                     sim_tb + " {plusargs}", "--sim-random", args.sim_random, "--build",
                     f"{build}/top_sim", "--jobs", top_jobs]),
        ("units verilator", [sys.executable, "dv/run_units.py", "--sim", "verilator",
                             "--verilator", vl, "--build", f"{build}/units", "--jobs",
                             top_jobs]),
        ("top verilator", [sys.executable, "dv/run_tests.py", "--sim", "verilator",
                           "--verilator", vl, "--build", f"{build}/top_vl", "--jobs", top_jobs]),
        ("jtag", [sys.executable, "dv/run_jtag.py", "--verilator", vl, "--build", f"{build}/jtag",
                  "--jobs", top_jobs, "--build-timeout", "1800"]),
        ("bira maps", [sys.executable, "dv/run_bira_maps.py", "--sim", sim_tb.split(" -f ")[0],
                       "--build", f"{build}/bira_maps"]),
        ("lbist sim", [sys.executable, "dv/run_lbist_tests.py", "--sim", "sim", "--sim-cmd",
                       sim_tb + " {plusargs}", "--sim-random", args.sim_random, "--build",
                       f"{build}/lbist_sim", "--jobs", jobs]),
        ("lbist verilator", [sys.executable, "dv/run_lbist_tests.py", "--sim", "verilator",
                             "--verilator", vl, "--build", f"{build}/lbist_vl", "--jobs", jobs]),
        ("lbist jtag", [sys.executable, "dv/run_lbist_jtag.py", "--verilator", vl, "--build",
                        f"{build}/lbist_jtag", "--jobs", jobs, "--build-timeout", "1800"]),
        ("lbist model", [sys.executable, "dv/model/test_cmb_lbist_model.py"]),
        ("hub sim", [sys.executable, "dv/run_hub_tests.py", "--sim", "sim", "--sim-cmd",
                     sim_tb + " {plusargs}", "--sim-random", args.sim_random, "--build",
                     f"{build}/hub_sim", "--jobs", jobs]),
        ("hub verilator", [sys.executable, "dv/run_hub_tests.py", "--sim", "verilator",
                           "--verilator", vl, "--build", f"{build}/hub_vl", "--jobs",
                           top_jobs]),
        ("hub jtag sim", [sys.executable, "dv/run_hub_jtag_tests.py", "--sim", "sim", "--sim-cmd",
                          sim_tb + " {plusargs}", "--build", f"{build}/hub_jtag_sim", "--jobs",
                          jobs]),
        ("hub jtag verilator", [sys.executable, "dv/run_hub_jtag_tests.py", "--sim", "verilator",
                                "--verilator", vl, "--build", f"{build}/hub_jtag_vl", "--jobs",
                                top_jobs]),
        ("hub openocd", [sys.executable, "dv/run_hub_openocd.py", "--verilator", vl, "--build",
                         f"{build}/hub_openocd", "--jobs", jobs, "--build-timeout", "1800"]),
        ("hub model", [sys.executable, "dv/model/test_cmb_hub_model.py"]),
        ("hub scan model", [sys.executable, "dv/model/test_cmb_hub_scan.py"]),
    ]


def run_suite(name, cmd, log):
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        return name, result.returncode, handle.read(), time.time() - start


def main():
    parser = argparse.ArgumentParser(description="Run every test suite.")
    parser.add_argument("--sim-tb", required=True)
    parser.add_argument("--sim-random", required=True)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--skip", nargs="*", default=[],
                        help="suites to leave out, with _ for spaces (top_verilator)")
    args = parser.parse_args()
    os.makedirs(os.path.join(ROOT, args.build), exist_ok=True)
    known = known_failures()
    names = [s[0] for s in suites(args)]
    for name in args.only + args.skip:
        if name.replace("_", " ") not in names:
            print(f"run_all: no suite {name}")
            return 1
    skipped = []
    for name in args.skip:
        for suite in [name.replace("_", " ")] + SKIP_WITH.get(name.replace("_", " "), []):
            if suite not in skipped:
                skipped.append(suite)
    chosen = [s for s in suites(args)
              if (not args.only or s[0] in args.only) and s[0] not in skipped]
    for name in skipped:
        print(f"== {name}: left out on request")
    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(chosen)) as pool:
        futures = []
        for name, cmd in chosen:
            log = os.path.join(ROOT, args.build, name.replace(" ", "_") + ".log")
            futures.append(pool.submit(run_suite, name, cmd, log))
        for future in futures:
            name, code, text, took = future.result()
            print(f"== {name} ({took:.0f} s)")
            counted = False
            for line in text.splitlines():
                match = VERDICT.match(line)
                if match:
                    tag = match.group(2)
                    if match.group(1) == "PASS":
                        passed += 1
                    elif tag in known:
                        expected += 1
                        print(f"KNOWN {line}  [{known[tag]}]")
                    else:
                        failed += 1
                        print(line)
                    counted = True
                elif re.search(r"agreement|requirement|disagree|^MEASURE |^AGREE ", line):
                    print(line)
            closing = CLOSING.findall(text)
            if not counted and closing:
                suite_passed, suite_failed = (int(n) for n in closing[-1])
                passed += suite_passed
                failed += suite_failed
                counted = suite_passed + suite_failed > 0
                if suite_failed:
                    print(f"FAIL {name}: {suite_failed} failed")
            if not counted or (code != 0 and not text.strip()):
                failed += 1
                print(f"FAIL {name}: suite ran no test or could not run (exit {code})")
                print("\n".join(text.splitlines()[-15:]))
            elif code != 0 and CLOSING.search(text) is None:
                failed += 1
                print(f"FAIL {name}: exit {code}")
                print("\n".join(text.splitlines()[-15:]))
    if expected:
        print(f"known failures, listed in the README: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
