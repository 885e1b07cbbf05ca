#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import threading

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# name, file list, top, pass line, defines of the variants, seeds
UNITS = [
    ("models", "dv/tb/tb_models.f", "tb", r"TEST models PASS", [[]], [1]),
    ("collar", "dv/tb/tb_collar.f", "tb_collar", r"tb_collar: all checks passed", [[]], [1, 2]),
    ("collar_remap", "dv/formal/collar/tb_collar_remap.f", "tb_collar_remap",
     r"TEST tb_collar_remap PASS", [[]], [1]),
    ("march", "dv/tb/tb_march.f", "tb", r"errors? *[:=]? *0\b|0 errors", [[], ["TB_CFG_DEFAULT"]], [1]),
    ("repair", "dv/tb/tb_repair.f", "tb", r"tb_repair: PASS", [[], ["CMB_SMALL"]], [1, 2]),
    ("sched", "dv/tb/tb_sched.f", "tb", r"tb_sched: PASS", [[], ["CMB_SMALL"]], [1, 2]),
    ("access", "dv/tb/tb_access.f", "tb", r"tb_access: \d+ passed, 0 failed", [[]], [1]),
    ("bira", "dv/tb/tb_bira.f", "tb", r"tb_bira: PASS", [[]], [1]),
    ("tt", "dv/tb/tb_tt.f", "tb", r"tb_tt: all checks passed", [[]], [1, 2]),
    ("tt_formal", "dv/formal/tt/tb_tt_formal.f", "tb_tt_formal", r"tb_tt_formal: PASS", [[]], [1]),
    ("fault", "dv/tb/tb_fault.f", "tb", r"tb_fault: PASS", [[], ["CMB_SMALL"]], [1, 2]),
    ("lbist_seq", "dv/tb/tb_lbist_seq.f", "tb", r"tb_lbist_seq: \d+ tests PASS", [[]], [1, 2]),
    ("lbist_ctrl", "dv/tb/tb_lbist_ctrl.f", "tb", r"TEST tb_lbist_ctrl PASS",
     [[], ["LBIST_SMALL"], ["LBIST_MIXED"]], [1]),
    ("hub_fuse", "dv/tb/tb_hub_fuse.f", "tb", r"tb_hub_fuse: PASS",
     [[], ["HUB_SMALL"], ["CMB_HUB_FAKERAM"]], [1, 2]),
    ("hub_serve", "dv/tb/tb_hub_serve.f", "tb", r"tb_hub_serve: PASS",
     [[], ["HUB_SMALL"], ["CMB_HUB_FAKERAM"]], [1, 2]),
    ("hub_apb", "dv/tb/tb_hub_apb.f", "tb_hub_apb", r"tb_hub_apb: \d+ checks PASS", [[]], [1, 2]),
    ("hub_link", "dv/tb/tb_hub_link.f", "tb", r"tb_hub_link: PASS", [[], ["HUB_DEFAULT"]], [1, 2]),
]

# units that run in the simulator of record only, each with the reason
VERILATOR_SKIP = {
    "hub_link": "its Verilator build did not finish within 25 minutes",
}

FAIL = re.compile(r"\bFAIL(ED)?\b|%Error|\bError\b|[Aa]ssertion failed")


def flat_list(path, out):
    """Rewrites a file list with paths from the repository root."""
    base = os.path.dirname(os.path.join(ROOT, path))
    lines = []
    with open(os.path.join(ROOT, path)) as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith("//") or line.startswith("#"):
                continue
            if line.startswith("-F "):
                sub = os.path.relpath(os.path.join(base, line[3:].strip()), ROOT)
                lines.append("-F " + os.path.join(ROOT, sub))
            elif line.startswith("-") or line.startswith("+"):
                if line.startswith("+incdir+"):
                    inc = line[len("+incdir+"):]
                    lines.append("+incdir+" + resolve(base, inc))
                else:
                    lines.append(line)
            else:
                lines.append(resolve(base, line))
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def resolve(base, name):
    if name.startswith("../") or name.startswith("./"):
        return os.path.normpath(os.path.join(base, name))
    rooted = os.path.join(ROOT, name)
    if os.path.exists(rooted):
        return rooted
    return os.path.normpath(os.path.join(base, name))


def run(cmd, log, cwd, timeout):
    with open(log, "w") as handle:
        try:
            result = subprocess.run(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            handle.write("\nwall-clock time-out\n")
            code = -1
    with open(log) as handle:
        return code, handle.read()


def judge(code, text, pattern):
    if code != 0:
        return f"exit {code}"
    bad = [line for line in text.splitlines() if FAIL.search(line)
           and not re.search(r"\b0 failed|0 errors", line)]
    if bad:
        return bad[0].strip()[:160]
    if not re.search(pattern, text):
        return "no pass line"
    return None


# one Verilator build serves every seed of a unit and define set
BUILDS = {}
BUILDS_LOCK = threading.Lock()


def verilator_build(args, key, flat, top, defs):
    with BUILDS_LOCK:
        entry = BUILDS.setdefault(key, {"lock": threading.Lock(), "result": None})
    with entry["lock"]:
        if entry["result"] is None:
            obj = os.path.join(args.build, args.sim, key, "obj")
            os.makedirs(obj, exist_ok=True)
            build = [*shlex.split(args.verilator), "--binary", "--timing", "--assert",
                     "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-initial", "unique",
                     "--x-assign", "unique", "-Mdir", obj, "-o", "vtb", "-f", flat,
                     "--top-module", top, *defs]
            if args.coverage:
                build += ["--coverage-line", "--coverage-user"]
            log = os.path.join(args.build, args.sim, key, "build.log")
            code, _ = run(build, log, ROOT, args.build_timeout)
            entry["result"] = (code, os.path.join(obj, "vtb"), log)
        return entry["result"]


def one_job(args, unit, defines, seed):
    name, flist, top, pattern, _, _ = unit
    tag = "_".join([name] + [d.lower() for d in defines] + [f"s{seed}"])
    work = os.path.join(args.build, args.sim, tag)
    os.makedirs(work, exist_ok=True)
    flat = os.path.join(work, "files.f")
    flat_list(flist, flat)
    defs = [f"+define+{d}" for d in defines]
    log = os.path.join(work, "run.log")
    if args.sim == "verilator":
        key = "_".join([name] + [d.lower() for d in defines] + ["build"])
        code, binary, build_log = verilator_build(args, key, flat, top, defs)
        if code != 0:
            return tag, f"Verilator build failed, see {build_log}"
        cmd = [binary, f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", f"+seed={seed}"]
        if args.coverage:
            cmd.append(f"+verilator+coverage+file+{os.path.join(work, 'coverage.dat')}")
    else:
        cmd = shlex.split(args.sim_cmd.format(filelist=flat, top=top, seed=seed)) + defs
        cmd.append(f"+seed={seed}")
    code, text = run(cmd, log, ROOT, args.timeout)
    verdict = judge(code, text, pattern)
    return tag, verdict if verdict is None else f"{verdict} (see {log})"


def main():
    parser = argparse.ArgumentParser(description="Run the unit testbenches.")
    parser.add_argument("units", nargs="*")
    parser.add_argument("--sim", choices=("sim", "verilator"), default="sim")
    parser.add_argument("--sim-cmd", default="")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "units"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a run")
    parser.add_argument("--build-timeout", type=int, default=2400,
                        help="wall-clock seconds a Verilator build")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only: line, branch and cover-point data in each work folder")
    args = parser.parse_args()
    if args.sim == "sim" and not args.sim_cmd:
        sys.exit("run_units: --sim-cmd is required for the simulator of record")
    units = [u for u in UNITS if not args.units or u[0] in args.units]
    if args.sim == "verilator":
        for unit in units:
            if unit[0] in VERILATOR_SKIP:
                print(f"SKIP {unit[0]} (verilator): {VERILATOR_SKIP[unit[0]]}", flush=True)
        units = [u for u in units if u[0] not in VERILATOR_SKIP]
    jobs = [(u, d, s) for u in units for d in u[4] for s in u[5]]
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(one_job, args, *job) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            tag, verdict = future.result()
            if verdict is None:
                passed += 1
                print(f"PASS {tag}", flush=True)
            else:
                failed += 1
                print(f"FAIL {tag}: {verdict}", flush=True)
    print(f"units ({args.sim}): {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
