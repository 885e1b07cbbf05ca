#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
import typing

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
CLOSING = re.compile(r"(\d+) passed, (\d+) failed")
VERDICT = re.compile(r"^(PASS|FAIL|KNOWN) (\S+?)(?::| \(|$)")
SIMULATORS = ("sim", "verilator", "both")
# The hub's Verilator top-level runs are made by coverage, as the memory BIST's are, so the
# skip name of the latter leaves them out too.
SKIP_WITH = {"top verilator": ["hub verilator", "hub jtag verilator"]}


class KnownFailure(typing.NamedTuple):
    line: int
    test: str
    sim: str
    pattern: typing.Pattern
    reason: str

    def lists(self, test, sim):
        return self.test == test and sim in SIMULATORS[:2] and self.sim in (sim, "both")


def known_failures():
    """The entries of the known-failure list. A line that cannot be read ends the run."""
    entries = []
    if not os.path.exists(KNOWN):
        return entries
    with open(KNOWN) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = [p.strip() for p in re.split(r"\s\|\s", text, maxsplit=3)]
            where = f"{os.path.relpath(KNOWN, ROOT)}:{number}"
            if len(parts) != 4 or not all(parts) or parts[1] not in SIMULATORS:
                sys.exit(f"{where}: expected 'test | sim, verilator or both | message pattern "
                         f"| reason'")
            try:
                pattern = re.compile(parts[2])
            except re.error as error:
                sys.exit(f"{where}: pattern {parts[2]!r}: {error}")
            # an entry excuses one failure, never any message
            if pattern.search(""):
                sys.exit(f"{where}: pattern {parts[2]!r} matches an empty message")
            entries.append(KnownFailure(number, parts[0], parts[1], pattern, parts[3]))
    return entries


def excusing(entries, test, sim, message):
    """The entry that excuses this failure of test in sim, or None."""
    for entry in entries:
        if entry.lists(test, sim) and entry.pattern.search(message):
            return entry
    return None


def judge(entries, sim, test, verdict, took=None):
    """The kind of a test's outcome (PASS, KNOWN or FAIL) and the lines to print for it."""
    when = "" if took is None else f" ({took:.0f} s)"
    listed = [e for e in entries if e.lists(test, sim)]
    if verdict == "PASS":
        return "PASS", [f"PASS {test}{when}"] + [listed_pass(e, sim) for e in listed]
    message = verdict[6:] if verdict.startswith("FAIL: ") else verdict
    entry = excusing(entries, test, sim, message)
    if entry:
        return "KNOWN", [f"KNOWN {test}{when}: {message} [{entry.reason}]"]
    return "FAIL", [f"FAIL {test}{when}: {message}"] + [not_excused(e) for e in listed]


def summarize(entries, sim, results):
    """Print the counts of a suite's (test, verdict, ...) results; the exit code."""
    kinds = [judge(entries, sim, r[0], r[1])[0] for r in results]
    passed = kinds.count("PASS")
    known_seen = kinds.count("KNOWN")
    failed = kinds.count("FAIL")
    if known_seen:
        print(f"{known_seen} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


def listed_pass(entry, sim):
    return (f"LISTED {entry.test} passes in {sim}, remove line {entry.line} of "
            f"{os.path.relpath(KNOWN, ROOT)}")


def not_excused(entry):
    return (f"  not excused by line {entry.line} of {os.path.relpath(KNOWN, ROOT)} "
            f"({entry.sim}, {entry.pattern.pattern!r})")


def judge_line(entries, sim, line):
    """A runner's result line as (kind, test, lines to print), or None for another line.
    A FAIL line that an entry excuses becomes KNOWN, for runners that do not read the list."""
    match = VERDICT.match(line)
    if not match:
        return None
    kind, test = match.group(1), match.group(2)
    if kind == "PASS":
        return kind, test, [listed_pass(e, sim) for e in entries if e.lists(test, sim)]
    if kind == "FAIL":
        message = line.split(": ", 1)[1] if ": " in line else ""
        entry = excusing(entries, test, sim, message)
        if entry:
            return "KNOWN", test, [f"KNOWN {line[5:]} [{entry.reason}]"]
        return kind, test, [line] + [not_excused(e) for e in entries if e.lists(test, sim)]
    return kind, test, [line]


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


def suite_simulator(name):
    """The simulator a suite runs in, as the known-failure list names it; the models run none."""
    if name.endswith(" model"):
        return None
    return "sim" if name.endswith(" sim") or name == "bira maps" else "verilator"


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
    only = [name.replace("_", " ") for name in args.only]
    chosen = [s for s in suites(args) if (not only or s[0] in only) and s[0] not in skipped]
    if not chosen:
        print("run_all: no suite left to run")
        return 1
    for name in skipped:
        print(f"== {name}: left out on request")
    passed = failed = expected = listed = 0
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
                judged = judge_line(known, suite_simulator(name), line)
                if judged:
                    kind, _, lines = judged
                    if kind == "PASS":
                        passed += 1
                        listed += len(lines)
                    elif kind == "KNOWN":
                        expected += 1
                    else:
                        failed += 1
                    if lines:
                        print("\n".join(lines))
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
    if listed:
        print(f"listed known failures that passed: {listed}, remove their entries")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
