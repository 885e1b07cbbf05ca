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
BLOCKS = ["memory BIST", "logic BIST", "hub"]
PASSING = ("killed", "equivalent", "waived", "open")
OTHER = ["no-build", "line gone", "timeout", "not run", "error"]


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


def block_of(unit):
    if unit.startswith("lbist_"):
        return "logic BIST"
    if unit.startswith("hub_"):
        return "hub"
    return "memory BIST"


def shown_path(path):
    return os.path.relpath(path, ROOT) if os.path.abspath(path).startswith(ROOT + os.sep) else path


def read_listed(path, ids, kind, fields):
    """The rows of a tab-separated list by row id, and the problems found in it. A row
    needs every field filled."""
    listed = {}
    problems = []
    if not os.path.exists(path):
        return listed, problems
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            if raw.startswith("#") or not raw.strip():
                continue
            parts = [part.strip() for part in raw.rstrip("\n").split("\t", len(fields))]
            parts += [""] * (len(fields) + 1 - len(parts))
            ident = parts[0]
            where = f"{shown_path(path)}:{number}: {kind} {ident}"
            missing = [name for name, value in zip(fields, parts[1:]) if not value]
            if missing:
                problems.append(f"{where} gives no {' and no '.join(missing)}")
            if ident not in ids:
                problems.append(f"{where} names no row of the table")
            if ident in listed:
                problems.append(f"{where} is listed twice")
            listed[ident] = parts[1] if len(fields) == 1 else parts[1:]
    return listed, problems


def check_waivers(waivers, unit_of):
    """At most MAX_WAIVERS waivers in each block, counted over the whole table."""
    per_block = {}
    for ident in waivers:
        if ident in unit_of:
            block = block_of(unit_of[ident])
            per_block[block] = per_block.get(block, 0) + 1
    return [f"{count} waivers in the {block}, at most {MAX_WAIVERS} are allowed"
            for block, count in per_block.items() if count > MAX_WAIVERS]


def sby_sections(path):
    found = {}
    current = None
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            header = re.match(r"^\[(\w+)(?:\s+[^\]]*)?\]$", line)
            if header:
                current = header.group(1)
                found.setdefault(current, [])
            elif current and line and not line.startswith("#"):
                found[current].append(line)
    return found


def proof_refusal(path):
    """Why a proof file cannot stand for an unbounded proof of one row, or None."""
    if not os.path.isfile(path):
        return "file missing"
    sections = sby_sections(path)
    if "tasks" in sections:
        return "has a [tasks] section"
    modes = [line.split(None, 1)[1].strip() for line in sections.get("options", [])
             if line.split()[0] == "mode" and len(line.split()) > 1]
    if modes != ["prove"]:
        return f"mode {' '.join(modes) or 'not given'}, not prove"
    return None


def read_proofs(path, ids, waivers, open_rows):
    """The listed tool proofs as {id: (proof file, argument, refusal)} and the problems."""
    listed, problems = read_listed(path, ids, "proof", ["proof file", "argument"])
    proofs = {}
    for ident, (proof, argument) in listed.items():
        refusal = proof_refusal(os.path.join(ROOT, proof)) if proof else "no proof file"
        if proof and refusal:
            problems.append(f"proof {ident}: {proof} refused: {refusal}")
        if ident in waivers:
            problems.append(f"proof {ident}: the row is waived as well")
        if ident in open_rows:
            problems.append(f"proof {ident}: the row is listed as open as well")
        proofs[ident] = (proof, argument, refusal)
    return proofs, problems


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
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            handle.write(f"{command[0]}: {error}\n")
            return -1, time.time() - start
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


def trim_logs(folder, limit=1 << 20):
    """Cut the logs of a killed row to their first megabyte, because a fault that floods
    its log with messages can fill gigabytes."""
    for base, _, names in os.walk(folder):
        for name in names:
            path = os.path.join(base, name)
            if name.endswith(".log") and os.path.getsize(path) > limit:
                with open(path, "r+b") as handle:
                    handle.truncate(limit)
                    handle.seek(0, os.SEEK_END)
                    handle.write(b"\n[log cut at 1 MB by the mutation runner]\n")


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


def split_test(test):
    """(block, cases) of a test written <block>/<case>[,<case>...], or (None, [])."""
    block, _, cases = test.partition("/")
    if cases and block in CASE_RUNNERS:
        return block, cases.split(",")
    return None, []


def elaborate(args, folder, test):
    """Write the flat file list of a testbench and compile it. Returns None when it builds,
    else (result, seconds, detail)."""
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


def run_cases(args, folder, block, cases, log_name="sim.log"):
    """Run top-level cases of a block in a folder whose testbench was built."""
    runner = CASE_RUNNERS[block][0]
    command = [sys.executable, os.path.join("dv", runner), "--sim", "sim",
               "--sim-cmd", args.sim + " {plusargs}", "--build", os.path.join(folder, block),
               "--jobs", "1", "--timeout", str(args.timeout), *cases]
    sim_log = os.path.join(folder, log_name)
    code, took = run_command(command, folder, sim_log, args.timeout + 30)
    if code is None:
        return "timeout", took, f"wall clock over {args.timeout} s"
    with open(sim_log, errors="replace") as handle:
        text = handle.read()
    if code != 0 or not re.search(rf"^{len(cases)} passed, 0 failed$", text, re.M):
        return "fail", took, first_failure(sim_log, code)
    return "pass", took, ""


def simulate(args, folder, test):
    """Build and run one testbench in a prepared folder: pass, fail, no-build, timeout or error."""
    block, cases = split_test(test)
    bench = CASE_RUNNERS[block][1] if block else test
    outcome = elaborate(args, folder, bench)
    if outcome is not None:
        return outcome
    if block:
        return run_cases(args, folder, block, cases)

    fields = {"filelist": "sim.f", "top": top_module(folder, test), "seed": args.seed}
    sim_log = os.path.join(folder, "sim.log")
    code, took = run_command(shlex.split(args.sim.format(**fields)), folder, sim_log, args.timeout)
    if code is None:
        return "timeout", took, f"wall clock over {args.timeout} s"
    with open(sim_log, errors="replace") as handle:
        failed = any(FAIL_LINE.search(line) or ERROR_LINE.search(line) for line in handle)
    if code != 0 or failed:
        return "fail", took, first_failure(sim_log, code)
    return "pass", took, ""


def run_baselines(args, tests):
    """Run every test unmutated: {test: (result, seconds, detail)}. The top-level cases of a
    block share one copy and one build of its testbench, and each case runs once."""
    local = argparse.Namespace(**{**vars(args), "timeout": args.timeout or 600})
    unit_tests = [t for t in tests if not split_test(t)[0]]
    cases = {}
    for test in tests:
        block, names = split_test(test)
        if block:
            cases.setdefault(block, [])
            cases[block] += [n for n in names if n not in cases[block]]

    builds = {}
    for block in cases:
        folder = prepare(local, "base_" + block)
        start = time.time()
        builds[block] = (folder, elaborate(local, folder, CASE_RUNNERS[block][1]), time.time() - start)
        state = "fails: " + builds[block][1][2] if builds[block][1] else "builds"
        print(f"unmutated {block} testbench: {state} ({builds[block][2]:.1f} s)", flush=True)

    def run_one(task):
        kind, name = task
        if kind == "unit":
            return task, simulate(local, prepare(local, base_folder(name)), name)
        block, case = name
        folder, failed, _ = builds[block]
        if failed:
            return task, failed
        return task, run_cases(local, folder, block, [case], f"sim_{case}.log")

    tasks = [("unit", t) for t in unit_tests]
    tasks += [("case", (block, case)) for block in cases for case in cases[block]]
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for task, outcome in pool.map(run_one, tasks):
            outcomes[task] = outcome

    baseline = {}
    for test in tests:
        block, names = split_test(test)
        if not block:
            baseline[test] = outcomes[("unit", test)]
            continue
        parts = [outcomes[("case", (block, name))] for name in names]
        took = builds[block][2] + sum(part[1] for part in parts)
        bad = [(name, part) for name, part in zip(names, parts) if part[0] != "pass"]
        if bad:
            name, (result, _, detail) = bad[0]
            baseline[test] = (result, took, f"{name}: {detail}")
        else:
            baseline[test] = ("pass", took, "")
    for test in tests:
        result, took, detail = baseline[test]
        state = "passes" if result == "pass" else f"{result}: {detail}"
        print(f"unmutated {test}: {state} ({took:.1f} s)", flush=True)
    return baseline


def module_ports(path):
    """Module name, clocks and active-low resets of the one module of an RTL file."""
    with open(path) as handle:
        text = strip_comments(handle.read())
    found = re.search(r"\bmodule\s+(\w+)", text)
    # a vector input such as the engines' resets of the hub is data to the unit
    inputs = [name for kind, name in re.findall(r"\binput\s+([^,;)]*?)\b(\w+)\s*[,)]", text)
              if "[" not in kind]
    clocks = [n for n in inputs if re.fullmatch(r"\w*(clk|tck)\w*_i", n)]
    resets = [n for n in inputs if re.fullmatch(r"\w*rst\w*_ni", n)]
    return (found.group(1) if found else None), clocks, resets


def prove_equivalent(args, row, folder):
    """Run the unit-level equivalence command on a surviving row: (proved, detail)."""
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
        return True, f"proved equivalent by the unit equivalence check in {took:.0f} s"
    return False, ("not proved equivalent by the unit equivalence check "
                   + (f"(time-out after {took:.0f} s)" if code is None else f"(exit {code})"))


def run_proof(args, row, proof):
    """Run the listed proof of a surviving row on the unmutated sources: (proved, detail)."""
    folder = os.path.join(args.build, row["id"])
    workdir = os.path.join(folder, "proof")
    sby_file = os.path.join(ROOT, proof)
    command = [*shlex.split(args.sby), "-f", sby_file, "-d", workdir]
    code, took = run_command(command, os.path.dirname(sby_file), os.path.join(folder, "proof.log"),
                             args.timeout_equiv)
    if code is None:
        return False, f"{proof}: time-out after {took:.0f} s"
    # the status file holds the verdict, return code and seconds
    status_file = os.path.join(workdir, "status")
    verdict = open(status_file).read().split()[:1] if os.path.exists(status_file) else []
    if code == 0 and verdict == ["PASS"]:
        return True, f"proved equivalent by {proof} in {took:.0f} s"
    return False, f"{proof}: {' '.join(verdict) or 'ERROR'} (exit {code}) after {took:.0f} s"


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
    if args.unit:
        unknown = set(args.unit) - {r["unit"] for r in rows}
        if unknown:
            sys.exit("units without rows: " + " ".join(sorted(unknown)))
        return [r for r in rows if r["unit"] in args.unit], "units " + " ".join(args.unit)
    return rows, "whole table"


def print_counts(outcomes):
    """Counts per block and in all, one line each."""
    columns = ["rows", "killed", "proof", "unit", "waived", "open", "survived", "other"]
    totals = {block: dict.fromkeys(columns, 0) for block in BLOCKS + ["all"]}
    for row, shown, _, _, route in outcomes:
        key = route if shown == "equivalent" else ("other" if shown in OTHER else shown)
        for block in (block_of(row["unit"]), "all"):
            totals[block]["rows"] += 1
            totals[block][key] += 1
    print(f"\n{'':12} {'':>5} {'':>7} {'equivalent':>12}")
    print(f"{'block':12} {'rows':>5} {'killed':>7} {'proof':>5} {'unit':>6} {'waived':>7} "
          f"{'open':>5} {'survived':>9} {'other':>6}")
    for block in BLOCKS + ["all"]:
        count = totals[block]
        print(f"{block:12} {count['rows']:5} {count['killed']:7} {count['proof']:5} {count['unit']:6} "
              f"{count['waived']:7} {count['open']:5} {count['survived']:9} {count['other']:6}")
    return totals["all"]


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True,
                        help="simulator command template with {filelist}, {top} and {seed}")
    parser.add_argument("--elab", required=True,
                        help="compile-only command template with {filelist} and {top}")
    parser.add_argument("--equiv", default="",
                        help="unit-level equivalence command template for survivors without a "
                             "listed proof, with {top}, {workdir}, {gold}, {mutant}, {clocks} and "
                             "{resets} (comma lists, '-' when empty)")
    parser.add_argument("--sby", default="sby", help="SymbiYosys command for the listed proofs")
    parser.add_argument("--timeout-equiv", type=int, default=1200,
                        help="wall-clock seconds an equivalence check or listed proof")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    parser.add_argument("--open", default=os.path.join(HERE, "open.tsv"),
                        help="surviving rows listed as known issues until a test catches them")
    parser.add_argument("--proofs", default=os.path.join(HERE, "proofs.tsv"),
                        help="tool proofs of surviving rows: id, sby file, argument")
    parser.add_argument("--unit", action="append", help="run only the rows of this unit")
    parser.add_argument("--id", action="append", help="run only this row")
    parser.add_argument("--all", action="store_true", help="run every row (the default)")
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
    if args.all and (args.id or args.unit):
        sys.exit("--all runs every row and takes no --id or --unit")
    if not os.path.exists(args.table):
        sys.exit(f"{shown_path(args.table)} is missing")
    comments, rows = read_table(args.table)
    selected, scope = select_rows(args, rows)
    ids = {r["id"] for r in rows}
    waivers, problems = read_listed(args.waivers, ids, "waiver", ["reason"])
    problems += check_waivers(waivers, {r["id"]: r["unit"] for r in rows})
    open_rows, open_problems = read_listed(args.open, ids, "open survivor", ["reason"])
    problems += open_problems
    proofs, proof_problems = read_proofs(args.proofs, ids, waivers, open_rows)
    problems += proof_problems
    for problem in problems:
        print(f"error: {problem}")
    if not selected:
        print("mutants: the table has no rows")
        print(f"mutants: 0 passed, {len(problems) + 1} failed")
        return 1
    os.makedirs(args.build, exist_ok=True)
    start = time.time()

    # unmutated runs
    baseline = run_baselines(args, sorted({r["test"] for r in selected}))
    base_wall = time.time() - start

    # mutants
    def run_row(row):
        gone = check_line(row)
        if gone:
            return row, "line gone", 0.0, gone, ""
        base_result, base_took, _ = baseline[row["test"]]
        if base_result != "pass":
            return row, "not run", 0.0, f"{row['test']} fails unmutated", ""
        timeout = args.timeout or max(60, int(10 * base_took))
        local = argparse.Namespace(**{**vars(args), "timeout": timeout})
        folder = prepare(local, row["id"], row)
        result, took, detail = simulate(local, folder, row["test"])
        result = {"fail": "killed", "pass": "survived"}.get(result, result)
        if result == "killed":
            trim_logs(folder)
        route = ""
        if row["id"] in proofs:
            proof, _, refusal = proofs[row["id"]]
            if result == "killed":
                detail = f"{detail} (listed proof not needed)"
            elif result == "survived" and refusal:
                result, detail = "error", f"listed proof refused: {refusal}"
            elif result == "survived":
                proved, detail = run_proof(args, row, proof)
                result, route = ("equivalent", "proof") if proved else (result, "")
        elif result == "survived" and args.equiv:
            proved, detail = prove_equivalent(args, row, folder)
            result, route = ("equivalent", "unit") if proved else (result, "")
        return row, result, took, detail, route

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(run_row, selected))
    wall = time.time() - start

    print(f"\n{'id':5} {'unit':12} {'class':7} {'place':28} {'result':10} {'s':>6}  detail")
    shown_outcomes = []
    for row, result, took, detail, route in outcomes:
        shown = result
        if result == "survived" and row["id"] in waivers:
            shown, detail = "waived", waivers[row["id"]]
        elif result == "survived" and row["id"] in open_rows:
            shown, detail = "open", open_rows[row["id"]]
        shown_outcomes.append((row, shown, took, detail, route))
        place = f"{os.path.basename(row['file'])}:{row['line']}"
        print(f"{row['id']:5} {row['unit']:12} {row['class']:7} {place:28} {shown:10} {took:6.1f}  "
              f"{detail}")

    settled = [row["id"] for row, result, _, _, _ in outcomes
               if result in ("killed", "equivalent") and (row["id"] in waivers or row["id"] in open_rows)]
    if settled:
        print("listed as waived or open but no longer surviving: " + " ".join(settled))
    removable = [row for row, result, _, _, _ in outcomes if result in ("no-build", "line gone")]
    if removable:
        print("for removal (no build or line gone): " + " ".join(r["id"] for r in removable))
    if args.record or args.prune:
        outcome_of = {row["id"]: result for row, result, _, _, _ in outcomes}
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

    total = print_counts(shown_outcomes)
    kinds = {}
    for _, shown, _, _, _ in shown_outcomes:
        kinds[shown] = kinds.get(shown, 0) + 1
    parts = [f"{total['killed']} killed",
             f"{total['proof'] + total['unit']} equivalent ({total['proof']} by a listed proof, "
             f"{total['unit']} by the unit equivalence check)",
             f"{total['waived']} waived",
             f"{total['open']} open (listed as known issues)",
             f"{total['survived']} survived"]
    parts += [f"{kinds[kind]} {kind}" for kind in OTHER if kind in kinds]
    print(f"\n{scope}: {len(outcomes)} mutants in {wall:.0f} s on {args.jobs} jobs "
          f"(unmutated runs {base_wall:.0f} s): " + ", ".join(parts))
    passed = sum(1 for _, shown, _, _, _ in shown_outcomes if shown in PASSING)
    failed = len(shown_outcomes) - passed + len(problems)
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
