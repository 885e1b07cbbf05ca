#!/usr/bin/env python3
"""Run the drawn RTL faults of the mutant table against their unit testbenches."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]
COPIED = ["rtl", "dv", "include"]
SOURCE = re.compile(r"\.(sv|svh|v|vh|f)$")
FAIL_LINE = re.compile(r"\bFAIL\b")
# failures that the unit runner counts too, among them a concurrent assertion in the RTL
ERROR_LINE = re.compile(r"%Error|\bError\b|[Aa]ssertion failed")
MAX_WAIVERS = 2


def read_table(path):
    comments, rows = [], []
    with open(path) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if line.startswith("#"):
                comments.append(line)
            elif line.strip() and line.split("\t")[0] != "id":
                fields = line.split("\t")
                if len(fields) != len(COLUMNS):
                    sys.exit(f"{path}: row '{fields[0]}' has {len(fields)} fields, not {len(COLUMNS)}")
                rows.append(dict(zip(COLUMNS, fields)))
    return comments, rows


def write_table(path, comments, rows):
    with open(path, "w") as handle:
        for line in comments:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def read_list(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()]


def read_waivers(path, ids):
    waivers = {}
    problems = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                ident, _, reason = line.rstrip("\n").partition("\t")
                if not reason.strip():
                    problems.append(f"waiver {ident} gives no reason")
                if ident not in ids:
                    problems.append(f"waiver {ident} names no row of the table")
                waivers[ident] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers, problems


def read_open(path, ids):
    """Surviving rows that wait for a new test, each with its reason. Like a listed failing
    test they are shown and do not fail the run, and unlike a waiver they are not settled."""
    rows = {}
    problems = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                ident, _, reason = line.rstrip("\n").partition("\t")
                if not reason.strip():
                    problems.append(f"open survivor {ident} gives no reason")
                if ident not in ids:
                    problems.append(f"open survivor {ident} names no row of the table")
                rows[ident] = reason.strip()
    return rows, problems


def tokens_of(path):
    lines = []
    with open(path) as handle:
        for raw in handle:
            line = re.sub(r"//.*|#.*", "", raw).strip()
            if line:
                lines.append(line.split())
    return lines


def flatten(root, list_path, relative_to_list):
    """The file list with every path rewritten relative to the root of the copy."""
    base = os.path.dirname(list_path) if relative_to_list else root

    def resolve(path):
        full = os.path.normpath(os.path.join(base, path))
        if not os.path.exists(full):
            raise FileNotFoundError(f"{os.path.relpath(list_path, root)}: {path} not found")
        return os.path.relpath(full, root)

    out = []
    for words in tokens_of(list_path):
        line = []
        index = 0
        while index < len(words):
            word = words[index]
            if word in ("-f", "-F") and index + 1 < len(words):
                nested = os.path.normpath(os.path.join(base, words[index + 1]))
                out += flatten(root, nested, word == "-F")
                index += 2
                continue
            if word in ("-v", "-y") and index + 1 < len(words):
                line += [word, resolve(words[index + 1])]
                index += 2
                continue
            if word.startswith("+incdir+"):
                line.append("+incdir+" + "+".join(resolve(d) for d in word[8:].split("+") if d))
            elif not word.startswith(("-", "+")) and SOURCE.search(word):
                line.append(resolve(word))
            else:
                line.append(word)
            index += 1
        if line:
            out.append(" ".join(line))
    return out


def list_convention(root, list_path):
    """Whether the paths of a file list are relative to the list (True) or to the root (False)."""
    paths = [w for words in tokens_of(list_path) for w in words
             if not w.startswith(("-", "+")) and SOURCE.search(w)]
    from_root = all(os.path.exists(os.path.join(root, p)) for p in paths)
    from_list = all(os.path.exists(os.path.join(os.path.dirname(list_path), p)) for p in paths)
    if from_root:
        return False
    if from_list:
        return True
    raise FileNotFoundError(f"{os.path.relpath(list_path, root)}: paths resolve neither from the "
                            "repository root nor from the list")


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.S))


def top_module(root, test):
    path = os.path.join(root, "dv", "tb", test + ".sv")
    if os.path.exists(path):
        with open(path) as handle:
            text = strip_comments(handle.read())
        found = re.search(r"^\s*module\s+(?:automatic\s+|static\s+)?(\w+)", text, re.M)
        if found:
            return found.group(1)
    return test


def run_command(command, cwd, log, timeout):
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.time() - start


def first_failure(log, code):
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    for line in lines:
        if FAIL_LINE.search(line) or re.search(r"\b(error|fatal|assert)\b", line, re.I):
            return line.strip()[:90]
    return f"exit {code}"


def prepare(args, name, row=None):
    """Copy the sources into the build folder and apply the row's fault. Returns the folder."""
    folder = os.path.join(args.build, name)
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for part in COPIED:
        if os.path.isdir(os.path.join(ROOT, part)):
            shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part),
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    if row is not None:
        target = os.path.join(folder, row["file"])
        with open(target) as handle:
            lines = handle.read().split("\n")
        index = int(row["line"]) - 1
        text = lines[index]
        indent = text[: len(text) - len(text.lstrip())]
        lines[index] = indent + row["new"]
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
    return folder


def base_folder(test):
    """Folder name of an unmutated run, short even for a long list of cases."""
    slug = re.sub(r"\W+", "_", test)
    if len(slug) > 60:
        slug = slug[:40] + "_" + hashlib.sha256(test.encode()).hexdigest()[:10]
    return "base_" + slug


# top-level cases of a block: its runner and testbench
CASE_RUNNERS = {
    "lbist": ("run_lbist_tests.py", "tb_lbist_top"),
    "hub": ("run_hub_tests.py", "tb_hub_top"),
}


def simulate_case(args, folder, block, case):
    """Build a block's testbench, then run its top-level cases (comma-separated) through its runner."""
    runner, bench = CASE_RUNNERS[block]
    cases = case.split(",")
    outcome = elaborate(args, folder, bench)
    if outcome is not None:
        return outcome
    took = 0.0
    command = [sys.executable, os.path.join("dv", runner), "--sim", "sim",
               "--sim-cmd", args.sim + " {plusargs}", "--build", os.path.join(folder, block),
               "--jobs", "1", "--timeout", str(args.timeout), *cases]
    sim_log = os.path.join(folder, "sim.log")
    code, outcome_took = run_command(command, folder, sim_log, args.timeout + 30)
    took += outcome_took
    if code is None:
        return "timeout", took, f"wall clock over {args.timeout} s"
    with open(sim_log, errors="replace") as handle:
        text = handle.read()
    if code != 0 or not re.search(rf"^{len(cases)} passed, 0 failed$", text, re.M):
        return "fail", took, first_failure(sim_log, code)
    return "pass", took, ""


def elaborate(args, folder, test):
    """Write the flat file list of a testbench and compile it; None when it builds."""
    list_path = os.path.join(folder, "dv", "tb", test + ".f")
    if not os.path.exists(list_path):
        return "error", 0.0, f"no file list dv/tb/{test}.f"
    try:
        lines = flatten(folder, list_path, list_convention(folder, list_path))
    except FileNotFoundError as error:
        return "error", 0.0, str(error)
    with open(os.path.join(folder, "sim.f"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    fields = {"filelist": "sim.f", "top": top_module(folder, test), "seed": args.seed}
    elab_log = os.path.join(folder, "elab.log")
    code, took = run_command(shlex.split(args.elab.format(**fields)), folder, elab_log, args.timeout)
    if code is None:
        return "timeout", took, f"build over {args.timeout} s"
    if code != 0:
        return "no-build", took, first_failure(elab_log, code)
    return None


def simulate(args, folder, test):
    """Build and run one testbench in a prepared folder: pass, fail, no-build, timeout or error."""
    # a test written <block>/<case>[,<case>...] names top-level cases of that block
    block, _, cases = test.partition("/")
    if cases and block in CASE_RUNNERS:
        return simulate_case(args, folder, block, cases)
    list_path = os.path.join(folder, "dv", "tb", test + ".f")
    if not os.path.exists(list_path):
        return "error", 0.0, f"no file list dv/tb/{test}.f"
    try:
        lines = flatten(folder, list_path, list_convention(folder, list_path))
    except FileNotFoundError as error:
        return "error", 0.0, str(error)
    with open(os.path.join(folder, "sim.f"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    fields = {"filelist": "sim.f", "top": top_module(folder, test), "seed": args.seed}

    elab_log = os.path.join(folder, "elab.log")
    code, took = run_command(shlex.split(args.elab.format(**fields)), folder, elab_log, args.timeout)
    if code is None:
        return "timeout", took, f"build over {args.timeout} s"
    if code != 0:
        return "no-build", took, first_failure(elab_log, code)

    sim_log = os.path.join(folder, "sim.log")
    code, took_sim = run_command(shlex.split(args.sim.format(**fields)), folder, sim_log, args.timeout)
    took += took_sim
    if code is None:
        return "timeout", took, f"wall clock over {args.timeout} s"
    with open(sim_log, errors="replace") as handle:
        failed = any(FAIL_LINE.search(line) or ERROR_LINE.search(line) for line in handle)
    if code != 0 or failed:
        return "fail", took, first_failure(sim_log, code)
    return "pass", took, ""


def module_ports(path):
    """Module name, clocks and active-low resets of the one module of an RTL file."""
    with open(path) as handle:
        text = strip_comments(handle.read())
    found = re.search(r"\bmodule\s+(\w+)", text)
    inputs = re.findall(r"\binput\s+[^,;)]*?\b(\w+)\s*[,)]", text)
    clocks = [n for n in inputs if re.fullmatch(r"\w*(clk|tck)\w*_i", n)]
    resets = [n for n in inputs if re.fullmatch(r"\w*rst\w*_ni", n)]
    return (found.group(1) if found else None), clocks, resets


def prove_equivalent(args, row, folder):
    """Run the equivalence command on a surviving row: (proved, detail)."""
    top, clocks, resets = module_ports(os.path.join(folder, row["file"]))
    if not top:
        return False, "no module found for an equivalence proof"
    with open(os.path.join(folder, "sim.f")) as handle:
        sources = [line for line in handle.read().split() if line.startswith("rtl/")]
    lists = {}
    for name, base in (("gold", ROOT), ("mutant", folder)):
        lists[name] = os.path.join(folder, name + ".f")
        with open(lists[name], "w") as handle:
            handle.write("".join(os.path.join(base, s) + "\n" for s in sources))
    workdir = os.path.join(folder, "equiv")
    os.makedirs(workdir, exist_ok=True)
    command = args.equiv.format(top=top, workdir=workdir, gold=lists["gold"], mutant=lists["mutant"],
                                clocks=",".join(clocks) or "-", resets=",".join(resets) or "-")
    code, took = run_command(shlex.split(command), ROOT, os.path.join(folder, "equiv.log"),
                             args.timeout_equiv)
    if code == 0:
        return True, f"proved equivalent in {took:.0f} s"
    return False, "not proved equivalent" + (" (time-out)" if code is None else f" (exit {code})")


def check_line(row):
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return f"line gone: {row['file']} is missing"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return None
    # a line that only moved is followed, because the row still names the same line
    moved = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(moved) == 1:
        print(f"{row['id']}: {row['file']} line {number} moved to {moved[0]}")
        row["line"] = str(moved[0])
        return None
    return "line gone"


def select_rows(args, rows):
    if args.id:
        unknown = set(args.id) - {r["id"] for r in rows}
        if unknown:
            sys.exit("unknown ids: " + " ".join(sorted(unknown)))
        return [r for r in rows if r["id"] in args.id], "ids " + " ".join(args.id)
    if args.all:
        return rows, "all units"
    units = args.unit or read_list(args.enabled)
    known = {r["unit"] for r in rows}
    unknown = [u for u in units if u not in known]
    if unknown:
        sys.exit("units without rows: " + " ".join(unknown))
    return [r for r in rows if r["unit"] in units], "units " + " ".join(units) if units else ""


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True,
                        help="simulator command template with {filelist}, {top} and {seed}")
    parser.add_argument("--elab", required=True,
                        help="compile-only command template with {filelist} and {top}")
    parser.add_argument("--equiv", default="",
                        help="equivalence command template for survivors, with {top}, {workdir}, "
                             "{gold}, {mutant}, {clocks} and {resets} (comma lists, '-' when empty)")
    parser.add_argument("--timeout-equiv", type=int, default=1200, help="wall-clock seconds a proof")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--enabled", default=os.path.join(HERE, "enabled.txt"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    parser.add_argument("--open", default=os.path.join(HERE, "open.tsv"),
                        help="surviving rows listed as known issues until a test catches them")
    parser.add_argument("--unit", action="append", help="run the rows of this unit")
    parser.add_argument("--id", action="append", help="run this row")
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=0,
                        help="wall-clock seconds a run (default ten times the unmutated run, "
                             "at least 60)")
    parser.add_argument("--record", action="store_true",
                        help="write each result into the status column of the table")
    parser.add_argument("--prune", action="store_true",
                        help="remove rows that do not build or whose line is gone")
    return parser.parse_args()


def main():
    args = parse_args()
    args.build = os.path.abspath(args.build)
    for name, template in (("--sim", args.sim), ("--elab", args.elab)):
        if "{filelist}" not in template or "{top}" not in template:
            sys.exit(f"{name} needs {{filelist}} and {{top}} in its template")
    if not os.path.exists(args.table):
        if args.unit or args.id or args.all or read_list(args.enabled):
            sys.exit(f"{os.path.relpath(args.table, ROOT)} is missing")
        print("mutants: no unit enabled")
        return 0
    comments, rows = read_table(args.table)
    selected, scope = select_rows(args, rows)
    waivers, problems = read_waivers(args.waivers, {r["id"] for r in rows})
    open_rows, open_problems = read_open(args.open, {r["id"] for r in rows})
    problems += open_problems
    for problem in problems:
        print(f"error: {problem}")
    if not selected:
        print("mutants: no unit enabled")
        return 1 if problems else 0
    os.makedirs(args.build, exist_ok=True)

    # unmutated runs
    tests = sorted({r["test"] for r in selected})
    base_timeout = args.timeout or 600
    baseline = {}

    def run_base(test):
        local = argparse.Namespace(**{**vars(args), "timeout": base_timeout})
        return test, simulate(local, prepare(local, base_folder(test)), test)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, outcome in pool.map(run_base, tests):
            baseline[test] = outcome
            result, took, detail = outcome
            state = "passes" if result == "pass" else f"{result}: {detail}"
            print(f"unmutated {test}: {state} ({took:.1f} s)", flush=True)

    # mutants
    def run_row(row):
        gone = check_line(row)
        if gone:
            return row, "line gone", 0.0, gone
        base_result, base_took, _ = baseline[row["test"]]
        if base_result != "pass":
            return row, "not run", 0.0, f"{row['test']} fails unmutated"
        timeout = args.timeout or max(60, int(10 * base_took))
        local = argparse.Namespace(**{**vars(args), "timeout": timeout})
        folder = prepare(local, row["id"], row)
        result, took, detail = simulate(local, folder, row["test"])
        result = {"fail": "killed", "pass": "survived"}.get(result, result)
        if result == "survived" and args.equiv:
            proved, detail = prove_equivalent(args, row, folder)
            result = "equivalent" if proved else result
        return row, result, took, detail

    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(run_row, selected))
    wall = time.time() - start

    print(f"\n{'id':5} {'unit':7} {'class':7} {'place':28} {'result':10} {'s':>6}  detail")
    counts = {}
    passed = failed = 0
    for row, result, took, detail in outcomes:
        shown = result
        if result == "survived" and row["id"] in waivers:
            shown = "waived"
            detail = waivers[row["id"]]
        elif result == "survived" and row["id"] in open_rows:
            shown = "open"
            detail = open_rows[row["id"]]
        counts[shown] = counts.get(shown, 0) + 1
        if shown in ("killed", "equivalent", "waived", "open"):
            passed += 1
        else:
            failed += 1
        place = f"{os.path.basename(row['file'])}:{row['line']}"
        print(f"{row['id']:5} {row['unit']:7} {row['class']:7} {place:28} {shown:10} {took:6.1f}  {detail}")

    removable = [row for row, result, _, _ in outcomes if result in ("no-build", "line gone")]
    if removable:
        print("for removal (no build or line gone): " + " ".join(r["id"] for r in removable))
    if args.record or args.prune:
        outcome_of = {row["id"]: result for row, result, _, _ in outcomes}
        kept = []
        for row in rows:
            result = outcome_of.get(row["id"])
            if args.prune and result in ("no-build", "line gone"):
                comments.append(f"# {row['id']} removed: {result}")
                continue
            if args.record and result in ("killed", "survived", "equivalent"):
                row["status"] = result
            kept.append(row)
        write_table(args.table, comments, kept)

    order = ["killed", "equivalent", "waived", "open", "survived", "no-build", "line gone", "timeout", "not run", "error"]
    summary = ", ".join(f"{counts[k]} {k}" for k in order if k in counts)
    print(f"\n{scope}: {len(outcomes)} mutants in {wall:.0f} s on {args.jobs} jobs: {summary}")
    failed += len(problems)
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
