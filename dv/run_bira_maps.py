#!/usr/bin/env python3
"""Random fault maps through the redundancy analyzer, checked against the
exhaustive solver of the reference model."""

import argparse
import collections
import os
import random
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import cmb_bira_model as bm  # noqa: E402
from cmb_model import Repair  # noqa: E402

FILELIST = os.path.join("dv", "tb", "tb_bira_maps.f")
REQUIREMENT = 98.0
MAX_ACTIVE = 8
RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL.*)$", re.M)
VERILATOR_ERROR = re.compile(r"^\[\d+\] %Error: (.*)$", re.M)


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default="",
                        help="simulator command; {filelist}, {top}, {plusargs} and {seed} are "
                             "filled in, and missing ones are appended as -F, --top and plusargs")
    parser.add_argument("--verilator", default="",
                        help="Verilator command, to build and run the testbench with it instead")
    parser.add_argument("--maps", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "bira_maps"))
    parser.add_argument("--timeout", type=int, default=900, help="seconds for the simulation")
    parser.add_argument("--model-only", action="store_true",
                        help="generate and solve the maps without simulating")
    parser.add_argument("--results", default="",
                        help="compare an existing result file instead of simulating")
    parser.add_argument("--run-size", type=int, default=0,
                        help="maps in every run (default: random, 1 to 8)")
    parser.add_argument("--show", type=int, default=20,
                        help="reference mismatches printed in full")
    return parser.parse_args()


# maps bound to runs

class Run:
    def __init__(self):
        self.maps = []

    @property
    def span(self):
        return max(fm.depth for fm in self.maps)

    @property
    def mask(self):
        return sum(1 << fm.macro for fm in self.maps)


def group_runs(maps, seed, run_size=0):
    """Pack the maps into runs of up to eight macros, each map on a macro of
    its class that is free in the run."""
    rng = random.Random(seed * 7919 + 1)
    runs = []
    run, size, used = None, 0, set()
    for fm in maps:
        free = [m for m in bm.macros_of(fm.kind) if m not in used]
        if run is None or len(run.maps) >= size or not free:
            run = Run()
            runs.append(run)
            size = run_size or rng.choice((1, 2, 3, 5, 8, 8, 8))
            used = set()
            free = bm.macros_of(fm.kind)
        fm.macro = rng.choice(free)
        used.add(fm.macro)
        run.maps.append(fm)
    return runs


def write_run(out, rng, run, records, analyzed):
    out.write(f"run {len(run.maps)} {run.mask:x} {int(analyzed)}\n")
    for fm in run.maps:
        out.write(f"map {fm.index} {fm.macro} {fm.repair.word():08x} {fm.defects.word():011x}\n")
    out.write(f"idle {rng.randint(1, 4)}\n")
    events = collections.defaultdict(list)
    for fm in run.maps:
        for rec in records[fm.index]:
            events[rec.seq].append((fm.macro, rec))
    cycles = len(events) + 8 + 2 * len(run.maps)
    for seq in sorted(events):
        if rng.random() < 0.04:
            gap = rng.randint(1, 3)
            out.write(f"idle {gap}\n")
            cycles += gap
        fails = events[seq]
        first = fails[0][1]
        out.write(f"cyc {first.row} {first.elem} {first.opi} {len(fails)}")
        for macro, rec in fails:
            out.write(f" {macro} {int(rec.multi)} {rec.col}")
        out.write("\n")
    out.write(f"idle {rng.randint(1, 3)}\ndone\n")
    return cycles


def write_stimulus(path, runs, records, seed):
    """Every run is analyzed. A few are followed by a run over the same
    macros that is not analyzed, with other faults, which must leave the
    results alone."""
    rng = random.Random(seed * 104729 + 3)
    other = bm.MapGen(seed * 104729 + 5)
    cycles = 0
    with open(path, "w") as out:
        for run in runs:
            cycles += write_run(out, rng, run, records, True)
            if rng.random() >= 0.05:
                continue
            extra = {}
            for fm in run.maps:
                noise = other.make(fm.index, fm.kind)
                noise.repair, noise.macro = fm.repair, fm.macro
                extra[fm.index] = bm.march_records(noise, run.span)
            cycles += write_run(out, rng, run, extra, False)
        out.write("end\n")
    return cycles


# simulation

def fill(template, filelist, seed, plusargs):
    cmd = template.format(filelist=filelist, top="tb", seed=seed, plusargs=" ".join(plusargs))
    words = shlex.split(cmd)
    if "{filelist}" not in template:
        words += ["-F", filelist]
    if "{top}" not in template:
        words += ["--top", "tb"]
    if "{plusargs}" not in template:
        words += plusargs
    return words


def simulate(args, stim, result):
    plusargs = [f"+stim={stim}", f"+out={result}"]
    log = os.path.join(args.build, "sim.log")
    if args.verilator:
        obj = os.path.join(args.build, "vl")
        build = shlex.split(args.verilator) + [
            "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "-O2", "-j", str(os.cpu_count() or 2), "-Mdir", obj, "-o", "vtb",
            "-F", FILELIST, "--top", "tb"]
        with open(os.path.join(args.build, "vl_build.log"), "w") as handle:
            if subprocess.run(build, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode:
                return "Verilator build failed, see vl_build.log"
        cmd = [os.path.join(obj, "vtb")] + plusargs + [f"+verilator+seed+{args.seed}",
                                                       "+verilator+error+limit+1000000"]
    else:
        cmd = fill(args.sim, FILELIST, args.seed, plusargs)
    if os.path.exists(result):
        os.remove(result)
    try:
        with open(log, "w") as handle:
            code = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=args.timeout).returncode
    except subprocess.TimeoutExpired:
        return f"simulation timed out after {args.timeout} s"
    with open(log) as handle:
        text = handle.read()
    found = RESULT.findall(text)
    if not found:
        return f"no result line (exit {code}), see {log}"
    if found[-1][1] != "PASS":
        return f"{found[-1][1]} (see {log})"
    failed = VERILATOR_ERROR.findall(text) if args.verilator else []
    if failed:
        return f"{len(failed)} errors in the simulation, first: {failed[0].strip()}"
    if code != 0:
        return f"exit {code} after PASS, see {log}"
    return None


def read_results(path):
    seen = {}
    kept = []
    summary = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] in ("res", "keep"):
                index = int(words[1])
                ana = int(words[3], 16)
                result = {
                    "macro": int(words[2]),
                    "verdict": ana & 3,
                    "overflow": ana >> 2 & 1,
                    "new_spares": ana >> 3 & 3,
                    "proposal": Repair.from_word(int(words[4], 16)),
                    "defects": bm.Defects.from_word(int(words[5], 16)),
                    "cycles": int(words[6]),
                    "word": " ".join(words[3:6]),
                }
                if words[0] == "res":
                    seen[index] = result
                else:
                    kept.append((index, result))
            elif words and words[0] == "runs":
                summary = dict(zip(words[0::2], map(int, words[1::2])))
    return seen, kept, summary


# reports

def map_text(fm, records):
    cells = sorted({(r.row, r.col, r.multi) for r in records})
    shown = ", ".join(f"({r},{c}{' multi' if m else ''})" for r, c, m in cells[:10])
    more = f" and {len(cells) - 10} more" if len(cells) > 10 else ""
    return (f"map {fm.index} ({fm.kind}, macro {fm.macro}): repair {bm.repair_text(fm.repair)}, "
            f"defects {fm.defects.text()}\n    faults: {'; '.join(fm.faults) or 'none'}\n"
            f"    {len(records)} records, failing words {shown}{more}")


def expected_text(solution, records):
    if solution is None:
        return "unrepairable"
    if not records:
        return "clean"
    return f"repairable with {solution.cost} spares, e.g. {bm.repair_text(solution.state)}"


def seen_text(got):
    text = bm.VERDICT_NAMES[got["verdict"]]
    if got["overflow"]:
        text += " (overflow)"
    if got["verdict"] == bm.VERDICT_REPAIR:
        text += f", {got['new_spares']} spares {bm.repair_text(got['proposal'])}"
    return text


def reference_mismatches(fm, ref, got):
    fields = []
    if got["verdict"] != ref.verdict:
        fields.append(f"verdict {bm.VERDICT_NAMES[got['verdict']]} "
                      f"(reference {bm.VERDICT_NAMES[ref.verdict]})")
    if got["overflow"] != int(ref.overflow):
        fields.append(f"overflow {got['overflow']} (reference {int(ref.overflow)})")
    if ref.verdict == bm.VERDICT_REPAIR == got["verdict"]:
        if got["new_spares"] != ref.new_spares:
            fields.append(f"new spares {got['new_spares']} (reference {ref.new_spares})")
        if bm.canonical(got["proposal"]) != bm.canonical(ref.proposal):
            fields.append(f"proposal {bm.repair_text(got['proposal'])} "
                          f"(reference {bm.repair_text(ref.proposal)})")
    if ref.verdict == bm.VERDICT_CLEAN == got["verdict"] \
            and bm.canonical(got["proposal"]) != bm.canonical(fm.repair):
        fields.append(f"clean proposal {bm.repair_text(got['proposal'])}")
    if not ref.overflow:
        exp, act = ref.defects, got["defects"]
        for k in (0, 1):
            same = (act.row_bad[k], act.row_many[k]) == (exp.row_bad[k], exp.row_many[k])
            if same and exp.row_bad[k] and not exp.row_many[k]:
                same = act.row_col[k] == exp.row_col[k]
            if not same:
                fields.append(f"spare row {k} defects [{act.text()}] (reference [{exp.text()}])")
                break
    return fields


def distribution(maps, records, solutions, runs):
    kinds = collections.Counter(fm.kind for fm in maps)
    faults = collections.Counter(f.split(" ")[0] + ("_" + f.split(" ")[1]
                                                    if f.startswith("spare") else "")
                                 for fm in maps for f in fm.faults)
    clean = sum(1 for fm in maps if not records[fm.index])
    unrep = sum(1 for s in solutions.values() if s is None)
    total = len(maps)
    print(f"maps: {total} in {len(runs)} runs; "
          + ", ".join(f"{k} {kinds[k]}" for k in bm.KINDS))
    print("fault kinds: " + ", ".join(f"{k} {v}" for k, v in sorted(faults.items())))
    print(f"solver: clean {clean}, repairable {total - clean - unrep}, unrepairable {unrep} "
          f"({100.0 * unrep / total:.1f}%); records {sum(len(r) for r in records.values())}")


def main():
    args = parse_args()
    os.makedirs(args.build, exist_ok=True)
    if not args.model_only and not args.sim and not args.verilator and not args.results:
        print("no simulator given (--sim or --verilator)")
        return 2

    # maps, records and expected results
    start = time.time()
    maps = bm.random_maps(args.maps, args.seed)
    runs = group_runs(maps, args.seed, min(args.run_size, MAX_ACTIVE))
    records, solutions, references = {}, {}, {}
    for run in runs:
        for fm in run.maps:
            recs = bm.march_records(fm, run.span)
            records[fm.index] = recs
            solutions[fm.index] = bm.solve(fm, recs)
            references[fm.index] = bm.reference(fm, recs)
    distribution(maps, records, solutions, runs)
    gap = [fm for fm in maps if (references[fm.index].verdict == bm.VERDICT_UNREPAIRABLE)
           != (solutions[fm.index] is None)]
    print(f"reference procedure against the solver: {len(maps) - len(gap)}/{len(maps)} agree")
    for fm in gap:
        print(f"  procedure gap on map {fm.index}: solver "
              f"{expected_text(solutions[fm.index], records[fm.index])}, procedure "
              f"{bm.VERDICT_NAMES[references[fm.index].verdict]}")
    stim = os.path.join(args.build, "maps.stim")
    cycles = write_stimulus(stim, runs, records, args.seed)
    print(f"model and stimulus: {time.time() - start:.1f} s, about {cycles} cycles")
    if args.model_only:
        return 0

    # simulation
    error = None
    result = args.results
    if not result:
        result = os.path.join(args.build, "maps.out")
        start = time.time()
        error = simulate(args, stim, result)
        print(f"simulation: {time.time() - start:.1f} s")
        if error:
            print(f"simulation failed: {error}")
    if not os.path.exists(result):
        print("FAIL: the simulation wrote no results")
        return 1
    seen, kept, summary = read_results(result)
    if summary:
        print(f"testbench: {summary.get('runs', 0)} runs, {summary.get('cycles', 0)} cycles, "
              f"busy low at run_done in {summary.get('idle_at_done', 0)} runs, "
              f"result not cleared at start for {summary.get('kept_ana', 0)} maps")

    # verdicts against the solver, proposals against the fails
    agree = 0
    disagreements, uncovered, unreachable, mismatches = [], [], [], []
    spare_counts = []
    for fm in maps:
        got = seen.get(fm.index)
        recs = records[fm.index]
        solution = solutions[fm.index]
        if got is None:
            disagreements.append((fm, "no result"))
            continue
        if (got["verdict"] in (bm.VERDICT_CLEAN, bm.VERDICT_REPAIR)) == (solution is not None):
            agree += 1
        else:
            disagreements.append((fm, seen_text(got)))
        if got["verdict"] == bm.VERDICT_REPAIR:
            cells = bm.fail_cells(fm, recs)
            if not bm.covers(fm, cells, got["proposal"]):
                uncovered.append(fm)
            cost = bm.state_cost(fm, cells, got["proposal"])
            if cost is None:
                unreachable.append(fm)
            elif cost != got["new_spares"]:
                spare_counts.append((fm, cost))
        fields = reference_mismatches(fm, references[fm.index], got)
        if fields:
            mismatches.append((fm, fields))

    for fm, seen_as in disagreements:
        print(f"DISAGREE {map_text(fm, records[fm.index])}\n    expected "
              f"{expected_text(solutions[fm.index], records[fm.index])}, seen {seen_as}")
    for fm in uncovered:
        print(f"UNCOVERED {map_text(fm, records[fm.index])}\n    proposal "
              f"{bm.repair_text(seen[fm.index]['proposal'])} leaves a fail uncovered")
    for fm in unreachable:
        print(f"UNREACHABLE {map_text(fm, records[fm.index])}\n    proposal "
              f"{bm.repair_text(seen[fm.index]['proposal'])} is not reachable from the "
              f"repair state")
    for fm, cost in spare_counts:
        print(f"note: map {fm.index} reports {seen[fm.index]['new_spares']} new spares for a "
              f"proposal that costs {cost}")

    changed = [(index, got) for index, got in kept
               if index in seen and got["word"] != seen[index]["word"]]
    for index, got in changed:
        print(f"CHANGED map {index} (macro {got['macro']}): result {seen[index]['word']} became "
              f"{got['word']} after a run that was not analyzed")

    counts = collections.Counter(f.split(" ")[0] + (" " + f.split(" ")[1]
                                                   if f.startswith(("new", "spare", "clean"))
                                                   else "")
                                 for _, fields in mismatches for f in fields)
    print(f"reference procedure mismatches (information): {len(mismatches)} maps"
          + (": " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())) if counts else ""))
    for fm, fields in mismatches[:args.show]:
        print(f"  map {fm.index} ({fm.kind}, {bm.repair_text(fm.repair)}): {'; '.join(fields)}")

    total = len(maps)
    percent = 100.0 * agree / total
    print(f"bira agreement: {agree}/{total} = {percent:.1f}% (requirement {REQUIREMENT:.0f}%)")
    print(f"runs not analyzed: {len(kept)} results kept, {len(changed)} changed")
    failed = percent < REQUIREMENT or uncovered or unreachable or changed or error
    print(f"{0 if failed else 1} passed, {1 if failed else 0} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
