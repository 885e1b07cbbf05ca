#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import cmb_lbist_model as lm  # noqa: E402

FILELIST = "dv/jtag/tb_lbist_jtag.f"
# the memory BIST's harness serves this testbench too, under the class name it expects
HARNESS = "dv/jtag/harness.cpp"
SCRIPT = "dv/jtag/lbist_test.tcl"
CONFIG = "small"

# both runs take segment 1 from the entry registers
SEG = 1
RUN_CFG = SEG | 1 << 8
RUN = dict(patterns=3, div=2, gap=2, loc=True, seed=0x1357_9BDF, mask=0x4)
DUMP = dict(patterns=2, div=1, gap=1, loc=False, seed=0x0BAD_F00D, mask=0x0, dump=True)

PASS, FAIL = 1, 2

SUMMARY = re.compile(r"^checks: (\d+) passed, (\d+) failed$", re.M)
CHECK = re.compile(r"^(PASS|FAIL) ", re.M)


class SetupError(Exception):
    pass


def status_segment(run_done, outcome, err):
    """Status segment of a quiet bridge after reset with the strap low."""
    value = 1 << 1 | 1 << 7 | 1 << 13
    if run_done:
        value |= 1 << 4 | SEG << 10
    if outcome == PASS:
        value |= 1 << 5
    if outcome == FAIL:
        value |= 1 << 6
    if err:
        value |= 1 << 9
    return value


def run_status(outcome):
    return outcome | 1 << 3 | SEG << 8 | 1 << 16


def entry_words(cfg, fields, signature):
    entry = lm.Entry(signature=signature, **fields)
    if not entry.legal():
        raise SetupError(f"entry {fields} is not legal")
    return entry.words()[:6]


def expected_values():
    cfg = lm.CONFIGS[CONFIG]
    values = {"idcode": cfg.idcode, "id": 0x434D_4C01}
    runs = {}

    signature = lm.run_test(cfg, SEG, lm.Entry(signature=0, **RUN)).signature
    runs["entry"] = entry_words(cfg, RUN, signature)
    values["status_boot"] = status_segment(False, 0, False)
    values["status_run"] = status_segment(True, PASS, False)
    values["run_status"] = run_status(PASS)
    values["run_sig0"] = signature & 0xFFFF_FFFF
    values["seg_status"] = PASS

    # the dump run expects the complement of its signature, so it fails
    result = lm.run_test(cfg, SEG, lm.Entry(signature=0, **DUMP))
    wrong = ~result.signature & ((1 << cfg.misr_w) - 1)
    runs["dump_entry"] = entry_words(cfg, DUMP, wrong)
    if len(result.dump) != cfg.seg_len[SEG]:
        raise SetupError(f"the model dumps {len(result.dump)} slices")
    dump = []
    for position, (index, bits) in enumerate(result.dump):
        count = min(cfg.fifo_depth, len(result.dump) - position)
        dump += [index, bits & 0xFFFF_FFFF, bits >> 32 & 0xFFFF_FFFF, count]
    values["dump"] = dump
    values["status_dump"] = status_segment(True, FAIL, True)
    values["dump_status"] = run_status(FAIL)
    values["dump_sig0"] = result.signature & 0xFFFF_FFFF
    values["dump_seg_status"] = FAIL | 1 << 16

    # STATUS: LOGIC_READY with and without ERR and FENCE
    values["status_err"] = 1 << 2 | 1 << 3 | 1 << 4
    values["status_clear"] = 1 << 2

    runs["seg"] = SEG
    runs["run_cfg"] = RUN_CFG
    return runs, values


def tcl_value(value):
    if isinstance(value, (list, tuple)):
        return "{" + " ".join(f"{v:#x}" for v in value) + "}"
    return f"{value:#x}"


def write_setup(path, runs, values):
    with open(path, "w") as handle:
        for name, table in (("run", runs), ("expected", values)):
            lines = [f"{key} {tcl_value(value)}" for key, value in table.items()]
            handle.write(f"array set {name} {{\n    " + "\n    ".join(lines) + "\n}\n")


def build(args, out):
    cmd = shlex.split(args.verilator) + [
        "--cc", "--exe", "--build", "-O2", "-j", str(args.jobs), "--assert",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-initial", "unique",
        "--x-assign", "unique", "-Mdir", os.path.join(out, "obj"), "-o", "vtb_lbist_jtag",
        "-f", args.filelist, "--top", "tb_lbist_jtag", "--prefix", "Vtb_jtag", HARNESS]
    with open(os.path.join(out, "build.log"), "w") as log:
        try:
            result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=args.build_timeout)
        except subprocess.TimeoutExpired:
            return None, f"build took longer than {args.build_timeout} s"
        except OSError as error:
            return None, f"cannot run Verilator: {error}"
    if result.returncode != 0:
        return None, f"build failed (exit {result.returncode}), see build.log"
    return os.path.join(out, "obj", "vtb_lbist_jtag"), None


def wait_for_port(path, harness, deadline):
    while time.monotonic() < deadline:
        if os.path.exists(path):
            with open(path) as handle:
                return int(handle.read().strip())
        if harness.poll() is not None:
            return None
        time.sleep(0.05)
    return None


def stop(process, grace):
    if process.poll() is None:
        try:
            process.wait(timeout=grace)
        except subprocess.TimeoutExpired:
            process.kill()
            process.wait(timeout=10)
    return process.returncode


def run(args, binary, out):
    runs, values = expected_values()
    setup = os.path.join(out, "setup.tcl")
    write_setup(setup, runs, values)
    port_file = os.path.join(out, "port")
    if os.path.exists(port_file):
        os.remove(port_file)

    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
    harness_cmd = [binary, "--port-file", port_file, "--timeout", str(args.timeout),
                   "--max-cycles", str(args.max_cycles)] + plusargs
    harness_log = open(os.path.join(out, "harness.log"), "w")
    harness = subprocess.Popen(harness_cmd, cwd=out, stdout=harness_log,
                               stderr=subprocess.STDOUT)
    deadline = time.monotonic() + args.timeout
    openocd_log_path = os.path.join(out, "openocd.log")
    try:
        port = wait_for_port(port_file, harness, time.monotonic() + 30)
        if port is None:
            stop(harness, 1)
            return "the harness did not open its port"

        adapter = ("adapter driver remote_bitbang; remote_bitbang host 127.0.0.1; "
                   f"remote_bitbang port {port}")
        openocd_cmd = shlex.split(args.openocd) + [
            "-c", adapter, "-c", "gdb_port disabled; tcl_port disabled; telnet_port disabled",
            "-f", setup, "-f", os.path.join(ROOT, SCRIPT)]
        with open(openocd_log_path, "w") as openocd_log:
            try:
                openocd = subprocess.run(openocd_cmd, cwd=out, stdout=openocd_log,
                                         stderr=subprocess.STDOUT,
                                         timeout=max(1.0, deadline - time.monotonic()))
                openocd_code = openocd.returncode
            except subprocess.TimeoutExpired:
                openocd_code = None
        harness_code = stop(harness, 10)
    finally:
        if harness.poll() is None:
            harness.kill()
            harness.wait(timeout=10)
        harness_log.close()

    with open(openocd_log_path) as handle:
        text = handle.read()
    failures = [line for line in text.splitlines() if line.startswith("FAIL ")]
    for line in failures:
        print("  " + line)
    summary = SUMMARY.findall(text)
    if openocd_code is None:
        return f"OpenOCD took longer than {args.timeout} s"
    if harness_code != 0:
        with open(os.path.join(out, "harness.log")) as handle:
            tail = handle.read().strip().splitlines()[-3:]
        for line in tail:
            print("  " + line)
        return f"harness exit {harness_code}"
    if failures:
        return f"{len(failures)} check(s) failed"
    if openocd_code != 0:
        return f"OpenOCD exit {openocd_code}, see openocd.log"
    if not summary:
        return "the script ended without its summary"
    passed, failed = (int(n) for n in summary[-1])
    if failed or passed == 0 or passed != len(CHECK.findall(text)):
        return f"summary reads {passed} passed, {failed} failed"
    print(f"lbist_jtag: {passed} checks passed")
    return None


def main():
    parser = argparse.ArgumentParser(
        description="OpenOCD test of the logic BIST's TAP over remote_bitbang.")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--openocd", default="openocd")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "lbist_jtag"))
    parser.add_argument("--filelist", default=FILELIST, help="file list of the testbench")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-timeout", type=int, default=600)
    parser.add_argument("--timeout", type=float, default=120.0,
                        help="seconds for the harness and OpenOCD together")
    parser.add_argument("--max-cycles", type=int, default=4000000,
                        help="engine cycles before the harness gives up")
    parser.add_argument("--seed", type=int, default=1, help="seed of the random start state")
    args = parser.parse_args()
    out = os.path.abspath(args.build)
    os.makedirs(out, exist_ok=True)

    start = time.monotonic()
    binary, reason = build(args, out)
    built = time.monotonic()
    if reason is None:
        try:
            reason = run(args, binary, out)
        except (lm.ModelError, SetupError) as error:
            reason = f"model: {error}"
        except OSError as error:
            reason = f"cannot run a tool: {error}"
    print(f"lbist_jtag: build {built - start:.1f} s, run {time.monotonic() - built:.1f} s")
    if reason is None:
        print("TEST lbist_jtag PASS")
        print("1 passed, 0 failed")
        return 0
    print(f"TEST lbist_jtag FAIL: {reason}")
    print("0 passed, 1 failed")
    return 1


if __name__ == "__main__":
    sys.exit(main())
