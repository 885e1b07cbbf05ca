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

import cmb_hub_scan as hs  # noqa: E402

FILELIST = "dv/jtag/tb_hub_ocd.f"
# the memory BIST's harness serves this testbench too, under the class name it expects
HARNESS = "dv/jtag/harness.cpp"
SCRIPT = "dv/jtag/hub_test.tcl"
PORT = 7

SUMMARY = re.compile(r"^checks: (\d+) passed, (\d+) failed$", re.M)
CHECK = re.compile(r"^(PASS|FAIL) ", re.M)


def expected_values():
    """Expected scans from the scan model of the same bench."""
    session = hs.jtag_bench(name="openocd")
    session.trst(1)
    session.tms_reset()
    hub_id = hs.value_of(session.scan_dr([0] * 32))
    session.select(hs.IR_HUBNET)
    session.hubnet({PORT})
    session.idle(2)
    session.select(0xF, {PORT: 1})
    bits, spans = hs.compose(session.root, [0], {PORT: [0] * 32})
    port_id = hs.value_of(hs.pick(session.scan_dr(bits), spans, PORT))
    return {"hub_idcode": hub_id, "port_idcode": port_id, "port_irlen": hs.ROOT_IR[PORT],
            "port_mask": 1 << PORT, "hubnet_len": session.root.nport + 2}


def write_setup(path, values):
    lines = [f"{key} {value:#x}" for key, value in values.items()]
    with open(path, "w") as handle:
        handle.write("array set expected {\n    " + "\n    ".join(lines) + "\n}\n")


def build(args, out):
    cmd = shlex.split(args.verilator) + [
        "--cc", "--exe", "--build", "-O2", "-j", str(args.jobs), "--assert",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-initial", "unique",
        "--x-assign", "unique", "-Mdir", os.path.join(out, "obj"), "-o", "vtb_hub_ocd",
        "-f", FILELIST, "--top", "tb_hub_ocd", "--prefix", "Vtb_jtag", HARNESS]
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
    return os.path.join(out, "obj", "vtb_hub_ocd"), None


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
    values = expected_values()
    setup = os.path.join(out, "setup.tcl")
    write_setup(setup, values)
    port_file = os.path.join(out, "port")
    if os.path.exists(port_file):
        os.remove(port_file)

    harness_cmd = [binary, "--port-file", port_file, "--timeout", str(args.timeout),
                   "--max-cycles", str(args.max_cycles),
                   "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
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
    print(f"hub_openocd: {passed} checks passed")
    return None


def main():
    parser = argparse.ArgumentParser(
        description="OpenOCD test of a port linked through the hub, over remote_bitbang.")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--openocd", default="openocd")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "hub_openocd"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=1200)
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
        except hs.ModelError as error:
            reason = f"model: {error}"
        except OSError as error:
            reason = f"cannot run a tool: {error}"
    print(f"hub_openocd: build {built - start:.1f} s, run {time.monotonic() - built:.1f} s")
    if reason is None:
        print("TEST hub_openocd PASS")
        print("1 passed, 0 failed")
        return 0
    print(f"TEST hub_openocd FAIL: {reason}")
    print("0 passed, 1 failed")
    return 1


if __name__ == "__main__":
    sys.exit(main())
