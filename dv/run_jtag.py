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

import cmb_model as cm  # noqa: E402

FILELIST = "dv/jtag/tb_jtag.f"
HARNESS = "dv/jtag/harness.cpp"
SCRIPT = "dv/jtag/test.tcl"

# macro 0 of controller 1 (next to TDO) has one cell stuck at 1
STUCK = {"ctrl": 1, "macro": 0, "row": 5, "bit": 9, "value": 1}

# software run of controller 1
RUN = {"run_cfg": cm.BUILTIN, "mask": 0x5, "addr_lo": 2, "addr_hi": 13}

SUMMARY = re.compile(r"^checks: (\d+) passed, (\d+) failed$", re.M)
CHECK = re.compile(r"^(PASS|FAIL) ", re.M)


def status_segment(model):
    """Status segment of a quiet bridge: BUSY and ACC_ERR clear, snapshot valid."""
    snapshot = ((model.run_busy, 3), (bool(model.event & cm.EV_RUN_DONE), 4),
                (model.run_fail, 5), (model.post_busy or model.fuse_busy, 6),
                (model.mem_ready, 7), (model.post_fail, 8),
                (model.capture is not None, 9), (model.run_stopped, 10))
    value = 1 << 1 | 1 << 12
    for flag, bit in snapshot:
        if flag:
            value |= 1 << bit
    return value


def split73(word):
    return [word & 0xFFFFFFFF, word >> 32 & 0xFFFFFFFF, word >> 64 & 0x1FF]


def expected_values():
    cfg = cm.CFG_SMALL
    values = {"idcode": cfg.idcode}

    # controller 0 runs a fault-free POST
    first = cm.Model(cfg)
    first.post_en = 1
    first.reset()
    first.boot()
    values["ctrl0_status"] = status_segment(first)

    # controller 1 waits for RELEASE, then runs March C- over a short range
    second = cm.Model(cfg)
    second.post_en = 0
    second.macros[STUCK["macro"]].add_stuck(STUCK["row"], STUCK["bit"], STUCK["value"])
    second.reset()
    second.boot()
    values["ctrl1_status"] = status_segment(second)
    values["id"] = second.read(cm.ID).value
    values["status_waiting"] = second.read(cm.STATUS).value
    if second.write(cm.CTRL, cm.RELEASE):
        raise cm.ModelError("RELEASE refused")
    values["status_released"] = second.read(cm.STATUS).value
    for addr, data in ((cm.RUN_CFG, RUN["run_cfg"]), (cm.MASK, RUN["mask"]),
                       (cm.ADDR_LO, RUN["addr_lo"]), (cm.ADDR_HI, RUN["addr_hi"]),
                       (cm.CTRL, cm.START)):
        if second.write(addr, data):
            raise cm.ModelError(f"write of {data:#x} to {addr:#x} refused")
    second.finish_run()
    values["status_done"] = status_segment(second)
    for name, addr in (("run_fails", cm.RUN_FAILS), ("cap_info", cm.CAP_INFO),
                       ("cap_exp0", cm.CAP_EXP0), ("cap_read0", cm.CAP_READ0),
                       ("macro_fail", cm.MACRO_FAIL), ("event", cm.EVENT),
                       ("fail_cnt0", cm.FAIL_CNT0)):
        values[name] = second.read(addr).value

    capture = second.capture
    if capture is None:
        raise cm.ModelError("the run has no capture, so the fault is not seen")
    diag = [second.run_fails] + split73(capture.read) + split73(capture.expected)
    diag += [capture.row, capture.opi, capture.elem, capture.macro, 1]
    values["diag"] = diag
    return values


def write_setup(path, values):
    run = " ".join(f"{name} {value:#x}" for name, value in RUN.items())
    expected = []
    for name, value in values.items():
        if isinstance(value, list):
            text = " ".join(f"{v:#x}" for v in value)
            expected.append(f"{name} {{{text}}}")
        else:
            expected.append(f"{name} {value:#x}")
    with open(path, "w") as handle:
        handle.write(f"array set run {{{run}}}\n")
        handle.write("array set expected {\n    " + "\n    ".join(expected) + "\n}\n")


def build(args, out):
    cmd = shlex.split(args.verilator) + [
        "--cc", "--exe", "--build", "-O2", "-j", str(args.jobs), "--assert",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-initial", "unique",
        "--x-assign", "unique", "-Mdir", os.path.join(out, "obj"), "-o", "vtb_jtag",
        "-f", FILELIST, "--top", "tb_jtag", HARNESS]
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
    return os.path.join(out, "obj", "vtb_jtag"), None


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

    plusargs = [f"+stuck_{name}={value}" for name, value in STUCK.items()]
    plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
    harness_cmd = [binary, "--port-file", port_file, "--timeout", str(args.timeout),
                   "--max-cycles", str(args.max_cycles)] + plusargs
    harness_log = open(os.path.join(out, "harness.log"), "w")
    harness = subprocess.Popen(harness_cmd, cwd=out, stdout=harness_log,
                               stderr=subprocess.STDOUT)
    deadline = time.monotonic() + args.timeout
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
        openocd_log_path = os.path.join(out, "openocd.log")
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
    print(f"jtag: {passed} checks passed")
    return None


def main():
    parser = argparse.ArgumentParser(description="OpenOCD test of the TAP over remote_bitbang.")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--openocd", default="openocd")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "jtag"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-timeout", type=int, default=600)
    parser.add_argument("--timeout", type=float, default=120.0,
                        help="seconds for the harness and OpenOCD together")
    parser.add_argument("--max-cycles", type=int, default=2000000,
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
        except cm.ModelError as error:
            reason = f"model: {error}"
        except OSError as error:
            reason = f"cannot run a tool: {error}"
    print(f"jtag: build {built - start:.1f} s, run {time.monotonic() - built:.1f} s")
    if reason is None:
        print("TEST jtag PASS")
        print("1 passed, 0 failed")
        return 0
    print(f"TEST jtag FAIL: {reason}")
    print("0 passed, 1 failed")
    return 1


if __name__ == "__main__":
    sys.exit(main())
