#!/usr/bin/env python3
import argparse
import concurrent.futures
import contextlib
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_all import CLOSING, judge, judge_line, known_failures  # noqa: E402
WAIVERS = os.path.join(ROOT, "dv", "coverage_waivers.txt")
MISSES = os.path.join(ROOT, "dv", "tests", "known_cover_misses.txt")
RTL = "rtl/"

# per block: its own RTL files, cover points and test plan; the library units it
# reuses are counted with the memory BIST
BLOCKS = {
    "mbist": {"files": lambda name: not name.startswith(("rtl/cmb_lbist_", "rtl/cmb_hub_")),
              "cover": os.path.join(ROOT, "dv", "tb", "cmb_cover.sv"),
              "plan": os.path.join(ROOT, "doc", "verification.rst")},
    "lbist": {"files": lambda name: name.startswith("rtl/cmb_lbist_"),
              "cover": os.path.join(ROOT, "dv", "tb", "cmb_lbist_cover.sv"),
              "plan": os.path.join(ROOT, "doc", "lbist_verification.rst")},
    "hub": {"files": lambda name: name.startswith("rtl/cmb_hub_"),
            "cover": os.path.join(ROOT, "dv", "tb", "cmb_hub_cover.sv"),
            "plan": os.path.join(ROOT, "doc", "hub_verification.rst")},
}
HUB_CASES = os.path.join(ROOT, "dv", "tests", "cases", "hub")
HUB_SCAN_PREFIXES = ("hub_jtag_", "hub_system_")
# the hub's points are named as in its plan, the others carry the plan's item number
HUB_LABEL = re.compile(r"^\s*([a-z]\w*)\s*:\s*$")
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"^\s*(c(\d\d)_\w+)\s*:\s*$")

DEFAULT_UNITS = ["march", "repair", "sched", "access", "bira", "tt", "fault", "collar"]


class CoverageError(Exception):
    pass


def parse_args():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage.")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--coverage-tool", default="verilator_coverage")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--suites", nargs="+", choices=("top", "units"), default=["top"],
                        help="the unit testbenches add a build each and are left out by default")
    parser.add_argument("--units", nargs="*", default=DEFAULT_UNITS)
    parser.add_argument("--tests", nargs="*", default=[], help="top-level cases (default: all)")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--uncovered", type=int, default=25, help="uncovered areas to list")
    parser.add_argument("--strict", action="store_true",
                        help="fail on a missed target, on a cover point not hit that is not "
                             "accepted as missed, and on an accepted miss that is hit")
    parser.add_argument("--reuse", action="store_true",
                        help="report on the data already in the build folder, run nothing")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="mbist",
                        help="mbist: cmb_top and its tests, lbist: cmb_lbist_top and its tests, "
                             "hub: cmb_hub_top and its top-level and JTAG tests")
    args = parser.parse_args()
    if args.block == "lbist" and "units" in args.suites:
        parser.error("the logic BIST is measured on its top-level tests only")
    if args.block == "hub":
        if "units" in args.suites:
            parser.error("the hub is measured on its top-level and JTAG tests only")
        args.suites = ["top", "jtag"]
    return args


def hub_case_split(selected):
    names = selected or sorted(os.path.basename(p)[:-3]
                               for p in glob.glob(os.path.join(HUB_CASES, "*.py")))
    scan = [n for n in names if n.startswith(HUB_SCAN_PREFIXES)]
    return [n for n in names if n not in scan], scan


def run_hub_scan(args, names, build):
    """The JTAG and system cases, through the JTAG runner's own steps, one data file a case."""
    import run_hub_jtag_tests as scan_runner
    options = argparse.Namespace(sim="verilator", sim_cmd="", build=build, jobs=args.jobs,
                                 timeout=900, seed=1,
                                 verilator=f"{args.verilator} --coverage-line --coverage-user")
    os.makedirs(build, exist_ok=True)
    known = known_failures()
    results, cases = [], []
    for name in names:
        try:
            cases.append(scan_runner.generate(name, build))
        except Exception as error:  # a broken case fails, never passes
            results.append((name, f"FAIL: vectors not generated: {error!r}"))
    for case in cases:
        case.plusargs.append(f"+verilator+coverage+file+{os.path.join(build, case.name)}.cov.dat")

    binaries = {}
    for bench in sorted({c.bench for c in cases}):
        binary, error = scan_runner.verilator_build(options, bench)
        if error:
            results += [(c.name, "FAIL: " + error) for c in cases if c.bench == bench]
            cases = [c for c in cases if c.bench != bench]
        binaries[bench] = binary

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, verdict, took in pool.map(lambda c: scan_runner.run_one(options, c, binaries),
                                            cases):
            results.append((name, verdict))
            print("\n".join(judge(known, "verilator", name, verdict, took)[1]), flush=True)
    for name, verdict in results:
        if verdict.startswith(("FAIL: vectors", "FAIL: Verilator")):
            print("\n".join(judge(known, "verilator", name, verdict)[1]))
    kinds = [judge(known, "verilator", name, verdict)[0] for name, verdict in results]
    passed = kinds.count("PASS")
    failed = kinds.count("FAIL")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


def run_suites(args):
    os.makedirs(args.build, exist_ok=True)
    runs = []
    runner = {"lbist": "dv/run_lbist_tests.py", "hub": "dv/run_hub_tests.py"}.get(
        args.block, "dv/run_tests.py")
    tests = args.tests
    if args.block == "hub":
        tests, scan_tests = hub_case_split(args.tests)
        if scan_tests:
            runs.append(("jtag", scan_tests))
    # an empty list runs every case of the block, except for the hub, whose split hands over
    # its top-level cases by name
    if "top" in args.suites and (tests or args.block != "hub"):
        runs.append(("top", [sys.executable, runner, "--sim", "verilator", "--coverage",
                             "--verilator", args.verilator, "--build",
                             os.path.join(args.build, "top"), "--jobs", str(args.jobs),
                             *tests]))
    if "units" in args.suites:
        runs.append(("units", [sys.executable, "dv/run_units.py", "--sim", "verilator",
                               "--coverage", "--verilator", args.verilator, "--build",
                               os.path.join(args.build, "units"), "--jobs", str(args.jobs),
                               *args.units]))
    known = known_failures()
    failed = []
    for name, cmd in runs:
        start = time.time()
        log = os.path.join(args.build, name + ".log")
        with open(log, "w") as handle:
            if name == "jtag":
                with contextlib.redirect_stdout(handle):
                    code = run_hub_scan(args, cmd, os.path.join(args.build, "jtag"))
            else:
                code = subprocess.run(cmd, cwd=ROOT, stdout=handle,
                                      stderr=subprocess.STDOUT).returncode
        with open(log) as handle:
            text = handle.read()
        bad = []
        for line in text.splitlines():
            judged = judge_line(known, "verilator", line)
            if judged is None:
                continue
            kind, _, lines = judged
            for shown in lines:
                print(f"  {shown}")
            if kind == "FAIL":
                bad.append(line)
        print(f"{name}: exit {code} in {time.time() - start:.0f} s, log {log}")
        # listed known failures do not fail the run, anything else that went wrong does
        if bad or (code != 0 and not CLOSING.search(text)):
            failed.append(name)
    return failed


def data_files(args):
    files = []
    if "top" in args.suites:
        files += sorted(glob.glob(os.path.join(args.build, "top", "*.cov.dat")))
        stims = glob.glob(os.path.join(args.build, "top", "*.stim"))
        if len(files) < len(stims):
            print(f"{len(stims) - len(files)} top-level runs left no coverage data")
    if "jtag" in args.suites:
        found = sorted(glob.glob(os.path.join(args.build, "jtag", "*.cov.dat")))
        vectors = glob.glob(os.path.join(args.build, "jtag", "*.vec"))
        if len(found) < len(vectors):
            print(f"{len(vectors) - len(found)} JTAG runs left no coverage data")
        files += found
    if "units" in args.suites:
        files += sorted(glob.glob(os.path.join(args.build, "units", "verilator", "*",
                                               "coverage.dat")))
    if not files:
        raise CoverageError(f"no coverage data under {args.build}")
    return files


def merge(args, files):
    merged = os.path.join(args.build, "merged.dat")
    result = subprocess.run([args.coverage_tool, "--write", merged, *files], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        raise CoverageError(f"{args.coverage_tool} could not merge: {result.stderr.strip()}")
    return merged


def span_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    """Coverage points keyed by source position, counts summed over module copies."""
    points = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: cannot parse: {line[:120]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise CoverageError(f"{path}:{number}: cannot parse field {item!r}")
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: no field {key}")
            name = os.path.relpath(os.path.join(ROOT, fields["f"]), ROOT)
            key = (name, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields["o"])
            if key not in points:
                points[key] = {"count": 0, "span": span_lines(fields.get("S", fields["l"])),
                               "hier": fields.get("h", "")}
            points[key]["count"] += int(match.group(2))
    return points


def synthesis_regions(lines):
    """Line numbers inside `ifndef SYNTHESIS blocks, nesting counted."""
    inside = set()
    depth = 0
    nested = 0
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if depth == 0:
            if stripped.startswith("`ifndef SYNTHESIS"):
                depth = 1
                nested = 0
                inside.add(number)
            continue
        inside.add(number)
        if re.match(r"`if(n)?def\b", stripped):
            nested += 1
        elif stripped.startswith("`endif"):
            if nested:
                nested -= 1
            else:
                depth = 0
    return inside


def anchored_lines(lines, first):
    """The anchored line, or the whole function when the line opens one."""
    if not re.match(r"\s*function\b", lines[first - 1]):
        return {first}
    for number in range(first, len(lines) + 1):
        if re.match(r"\s*endfunction\b", lines[number - 1]):
            return set(range(first, number + 1))
    raise CoverageError(f"no endfunction after line {first}")


def read_waivers(sources, all_names):
    """Waived lines per file, with the waiver that took each one."""
    if not os.path.exists(WAIVERS):
        raise CoverageError(f"missing {os.path.relpath(WAIVERS, ROOT)}")
    waived = defaultdict(dict)
    waivers = []
    with open(WAIVERS) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = [p.strip() for p in re.split(r"\s\|\s", text, maxsplit=2)]
            if len(parts) != 3 or not all(parts):
                raise CoverageError(f"coverage_waivers.txt:{number}: expected 'file | anchor | "
                                    f"reason'")
            pattern, anchor, reason = parts
            names = [n for n in sources if fnmatch.fnmatch(n, pattern)]
            if not names:
                if any(fnmatch.fnmatch(n, pattern) for n in all_names):
                    continue
                raise CoverageError(f"coverage_waivers.txt:{number}: no RTL file {pattern}")
            taken = 0
            for name in names:
                lines = sources[name]
                if anchor == "`ifndef SYNTHESIS":
                    hits = synthesis_regions(lines)
                else:
                    found = [i for i, t in enumerate(lines, 1) if anchor in t]
                    if len(found) > 1:
                        raise CoverageError(f"coverage_waivers.txt:{number}: '{anchor}' is on "
                                            f"lines {found} of {name}, make it unique")
                    hits = anchored_lines(lines, found[0]) if found else set()
                for line in hits:
                    waived[name][line] = (number, anchor != "`ifndef SYNTHESIS")
                taken += len(hits)
            if not taken:
                raise CoverageError(f"coverage_waivers.txt:{number}: '{anchor}' not found in "
                                    f"{pattern}")
            waivers.append((number, pattern, anchor, reason))
    return waived, waivers


def measure(points, waived, block):
    files = defaultdict(lambda: {"lines": {}, "branches": {}, "waived": 0, "waived_hit": []})
    for (name, line, column, kind, comment), point in points.items():
        if not name.startswith(RTL) or not BLOCKS[block]["files"](name):
            continue
        entry = files[name]
        if line in waived[name]:
            entry["waived"] += 1
            waiver, checked = waived[name][line]
            if point["count"] and checked:
                entry["waived_hit"].append((line, waiver, point["count"]))
            continue
        # case items count as branches, as if/else arms and ?: arms do
        if kind == "branch" or (kind == "line" and comment == "case"):
            entry["branches"][(line, column, comment)] = point["count"]
        if kind in ("line", "branch"):
            for covered in point["span"]:
                if covered in waived[name]:
                    continue
                entry["lines"][covered] = max(entry["lines"].get(covered, 0), point["count"])
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report_files(files, target):
    print(f"\n{'file':30} {'lines':>15} {'branches':>15}  waived")
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        entry = files[name]
        lines = entry["lines"]
        branches = entry["branches"]
        line_hit = sum(1 for c in lines.values() if c)
        branch_hit = sum(1 for c in branches.values() if c)
        totals[0] += line_hit
        totals[1] += len(lines)
        totals[2] += branch_hit
        totals[3] += len(branches)
        print(f"{name:30} {line_hit:5}/{len(lines):<5}{percent(line_hit, len(lines)):5.1f}% "
              f"{branch_hit:5}/{len(branches):<5}{percent(branch_hit, len(branches)):5.1f}%  "
              f"{entry['waived']}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':30} {totals[0]:5}/{totals[1]:<5}{line_pct:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5}{branch_pct:5.1f}%")
    missed = []
    for what, value in (("lines", line_pct), ("branches", branch_pct)):
        if value < target:
            missed.append(f"MISSED {what}: {value:.1f}% against {target:.0f}%")
    for name, entry in sorted(files.items()):
        for line, waiver, count in entry["waived_hit"]:
            print(f"note: {name}:{line} is waived (waiver line {waiver}) but ran {count} times")
    return missed


def report_uncovered(files, sources, limit):
    """Runs of missed lines, a missed branch counting as its line, largest first."""
    areas = []
    for name, entry in files.items():
        missed = {line for line, count in entry["lines"].items() if not count}
        missed |= {line for (line, _, _), count in entry["branches"].items() if not count}
        known = sorted(set(entry["lines"]) | {line for line, _, _ in entry["branches"]})
        run = []
        for line in known:
            if line in missed:
                run.append(line)
                continue
            if run:
                areas.append((len(run), name, run[0], run[-1]))
            run = []
        if run:
            areas.append((len(run), name, run[0], run[-1]))
    areas.sort(key=lambda a: (-a[0], a[1], a[2]))
    print(f"\nuncovered areas, largest first ({len(areas)} in all)")
    for size, name, first, last in areas[:limit]:
        text = sources[name][first - 1].strip() if first <= len(sources[name]) else ""
        print(f"{size:4}  {name}:{first}-{last}  {text[:70]}")


def plan_bullets(plan):
    if not os.path.exists(plan):
        raise CoverageError(f"missing {os.path.relpath(plan, ROOT)}")
    with open(plan) as handle:
        text = handle.read()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n)", text, re.M | re.S)
    if not match:
        raise CoverageError(f"no 'Cover points' section in {os.path.relpath(plan, ROOT)}")
    bullets = []
    for line in match.group(1).splitlines():
        if line.startswith("* "):
            bullets.append(line[2:].strip())
        elif bullets and line.startswith("  ") and line.strip():
            bullets[-1] += " " + line.strip()
    if not bullets:
        raise CoverageError("the 'Cover points' section lists no cover point")
    return bullets


def plan_points(plan):
    """Names of the first column of the plan's cover point table."""
    if not os.path.exists(plan):
        raise CoverageError(f"missing {os.path.relpath(plan, ROOT)}")
    with open(plan) as handle:
        text = handle.read()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.M | re.S)
    if not match:
        raise CoverageError(f"no 'Cover points' section in {os.path.relpath(plan, ROOT)}")
    names = re.findall(r"^   ``(\w+)``\s", match.group(1), re.M)
    if not names:
        raise CoverageError("the 'Cover points' table lists no cover point")
    return names


def cover_counts(points, cover_file):
    counts = defaultdict(int)
    cover_name = os.path.relpath(cover_file, ROOT)
    for (name, _, _, kind, comment), point in points.items():
        if name == cover_name and kind == "user":
            # Verilator writes a doubled underscore of a label as _ and __05F
            label = re.sub(r"__0([0-9A-F]{2})", lambda m: chr(int(m.group(1), 16)),
                           comment.split(".")[-1])
            counts[label] += point["count"]
    return counts


def report_hub_covers(points):
    cover_file = BLOCKS["hub"]["cover"]
    if not os.path.exists(cover_file):
        raise CoverageError(f"missing {os.path.relpath(cover_file, ROOT)}")
    with open(cover_file) as handle:
        labels = [m.group(1) for m in map(HUB_LABEL.match, handle) if m]
    counts = cover_counts(points, cover_file)
    unknown = sorted(set(counts) - set(labels))
    if unknown:
        raise CoverageError(f"cover data names unknown cover points: {' '.join(unknown)}")
    names = plan_points(BLOCKS["hub"]["plan"])
    stray = sorted(l for l in set(labels) if l.split("__")[0] not in names)
    if stray:
        raise CoverageError(f"cover properties not in the plan: {' '.join(stray)}")
    missed, hit = [], []
    points_missed = 0
    print("\ncover points of the test plan")
    for name in names:
        # a point seen across cases has a property for each part, name__part
        mine = [l for l in dict.fromkeys(labels) if l == name or l.startswith(name + "__")]
        if not mine:
            print(f"    MISSED {name}: no cover property written")
            missed.append(name)
            points_missed += 1
            continue
        point_missed = False
        for label in mine:
            if label not in counts:
                print(f"    MISSED {label}: not elaborated in any run")
                missed.append(label)
                point_missed = True
            elif counts[label] == 0:
                print(f"    MISSED {label}")
                missed.append(label)
                point_missed = True
            else:
                print(f"    hit    {label} ({counts[label]})")
                hit.append(label)
        points_missed += point_missed
    print(f"cover points hit: {len(names) - points_missed} of {len(names)}, "
          f"MISSED {points_missed}")
    return missed, hit


def report_covers(points, block):
    if block == "hub":
        return report_hub_covers(points)
    cover_file = BLOCKS[block]["cover"]
    if not os.path.exists(cover_file):
        raise CoverageError(f"missing {os.path.relpath(cover_file, ROOT)}")
    with open(cover_file) as handle:
        labels = [m.group(1) for m in map(COVER_LABEL.match, handle) if m]
    counts = defaultdict(int)
    cover_name = os.path.relpath(cover_file, ROOT)
    for (name, _, _, kind, comment), point in points.items():
        if name == cover_name and kind == "user":
            label = comment.split(".")[-1]
            counts[label] += point["count"]
    unknown = sorted(set(counts) - set(labels))
    if unknown:
        raise CoverageError(f"cover data names unknown cover points: {' '.join(unknown)}")
    bullets = plan_bullets(BLOCKS[block]["plan"])
    missed, hit_labels = [], []
    hit_total = 0
    print("\ncover points of the test plan")
    for index, bullet in enumerate(bullets, 1):
        mine = [l for l in dict.fromkeys(labels) if int(l[1:3]) == index]
        hit = [l for l in mine if counts.get(l)]
        hit_total += len(hit)
        hit_labels += hit
        print(f"{index:2}. {bullet[:90]}{'...' if len(bullet) > 90 else ''}")
        if not mine:
            print("    MISSED: no cover property written")
            missed.append(f"{index:02d}")
        for label in mine:
            count = counts.get(label, 0)
            if label not in counts:
                print(f"    MISSED {label}: not elaborated in any run")
                missed.append(label)
            elif count == 0:
                print(f"    MISSED {label}")
                missed.append(label)
            else:
                print(f"    hit    {label} ({count})")
    stray = [l for l in labels if not 1 <= int(l[1:3]) <= len(bullets)]
    if stray:
        raise CoverageError(f"cover points outside the plan's {len(bullets)} items: "
                            f"{' '.join(stray)}")
    total = len(dict.fromkeys(labels))
    print(f"cover points hit: {hit_total} of {total}, MISSED {len(missed)}")
    return missed, hit_labels


def accepted_misses(block):
    """The block's cover points accepted as not hit, each with its line and reason."""
    name = os.path.relpath(MISSES, ROOT)
    if not os.path.exists(MISSES):
        raise CoverageError(f"missing {name}")
    accepted = {}
    with open(MISSES) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = [p.strip() for p in re.split(r"\s\|\s", text, maxsplit=2)]
            if len(parts) != 3 or not all(parts) or parts[0] not in BLOCKS:
                raise CoverageError(f"{name}:{number}: expected 'block | cover point | reason' "
                                    f"with a block of {', '.join(sorted(BLOCKS))}")
            if parts[0] != block:
                continue
            if parts[1] in accepted:
                raise CoverageError(f"{name}:{number}: {parts[1]} is listed twice")
            accepted[parts[1]] = (number, parts[2])
    return accepted


def judge_covers(missed, hit, accepted):
    """The gate's failures: points missed and not accepted, and accepted points that are hit."""
    name = os.path.relpath(MISSES, ROOT)
    unknown = sorted(set(accepted) - set(missed) - set(hit))
    if unknown:
        raise CoverageError(f"{name} lists what is no cover point of this block: "
                            f"{' '.join(unknown)}")
    failures = []
    for point in missed:
        if point in accepted:
            number, reason = accepted[point]
            print(f"ACCEPTED {point}: not hit, line {number} of {name} ({reason})")
        else:
            failures.append(f"MISSED cover point {point}")
    for point in hit:
        if point in accepted:
            failures.append(f"HIT {point}: accepted as missed on line {accepted[point][0]} of "
                            f"{name}, delete that line")
    return failures


def main():
    args = parse_args()
    for tool in (args.verilator, args.coverage_tool):
        if shutil.which(tool.split()[0]) is None:
            print(f"run_coverage: {tool} not found")
            return 2
    try:
        start = time.time()
        failed = []
        if not args.reuse:
            if os.path.isdir(args.build):
                shutil.rmtree(args.build)
            failed = run_suites(args)
        merged = merge(args, data_files(args))
        points = read_points(merged)
        sources = {}
        all_names = [os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, RTL, "*.sv"))]
        for path in sorted(glob.glob(os.path.join(ROOT, RTL, "*.sv"))):
            name = os.path.relpath(path, ROOT)
            if BLOCKS[args.block]["files"](name):
                with open(path) as handle:
                    sources[name] = handle.read().splitlines()
        waived, waivers = read_waivers(sources, all_names)
        files = measure(points, waived, args.block)
        if not files:
            raise CoverageError("the data holds no point of the RTL")
        missed = report_files(files, args.target)
        accepted = accepted_misses(args.block)
        absent = sorted(set(sources) - set(files))
        if absent:
            print(f"no coverage point in: {' '.join(absent)}")
        report_uncovered(files, sources, args.uncovered)
        points_missed, points_hit = report_covers(points, args.block)
        print(f"\nexclusions ({len(waivers)}), from {os.path.relpath(WAIVERS, ROOT)}")
        for number, pattern, anchor, reason in waivers:
            print(f"  {pattern}: {anchor}  ({reason})")
    except CoverageError as error:
        print(f"run_coverage: {error}")
        return 2
    print(f"\ncoverage took {time.time() - start:.0f} s")
    try:
        missed += judge_covers(points_missed, points_hit, accepted)
    except CoverageError as error:
        print(f"run_coverage: {error}")
        return 2
    for line in missed:
        print(line)
    if failed:
        print(f"FAIL: runs failed in {' '.join(failed)}, so the figures are incomplete")
        return 1
    if args.strict and missed:
        print(f"FAIL: {len(missed)} targets or cover points missed, or accepted misses hit "
              f"(--strict)")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
