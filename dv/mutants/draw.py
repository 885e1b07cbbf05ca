#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutation runs and write them to the mutant table."""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]
HEADER = [
    "# Deliberate test bugs, one fault per row. run.py applies a row to a copy of the",
    "# sources in the build folder; the product RTL never holds one of them.",
    "# draw.py picks the lines and operators with shuf, from a random source made from the seed.",
]

DECL_KEYWORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "genvar", "localparam", "parameter", "typedef", "input", "output", "inout", "import",
    "export", "enum", "struct", "union", "var", "automatic", "function", "task",
}
STATEMENT_KEYWORDS = {
    "return", "begin", "end", "else", "if", "case", "assign", "default", "unique",
    "unique0", "priority", "endcase", "endfunction", "endtask", "endgenerate", "generate",
}
CONTROL_WORDS = {
    "state", "st", "fsm", "next", "valid", "vld", "ready", "rdy", "req", "ack", "busy",
    "start", "done", "en", "ena", "enable", "err", "error", "flag", "abort", "stop", "last",
    "fail", "hit", "pending", "evt", "event", "go", "irq", "we", "re", "cs", "sel", "grant",
    "take", "issue", "launch", "lock", "release", "owns", "stall", "hold", "active", "wait",
    "idle", "mode", "clr", "clear", "load", "update", "refuse", "refused", "reject", "ok",
    "accept", "halt", "found", "stopped", "aborted", "pend", "empty", "armed", "open", "sib",
    "keep", "drop", "dropped",
}
# read and write prefixes name data paths too, so they count only as the last word
CONTROL_LAST_WORDS = {"rd", "wr"}
CONDITION = re.compile(r"^(end\s+)?(else\s+)?((unique0?|priority)\s+)?(if|case[zx]?|while)\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|restrict|property|sequence|endproperty|endsequence)\b")
DECLARATION = re.compile(
    r"^([\w:]+)(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*;$")
WIRING = re.compile(r"^\.\w+\s*\(\s*[\w.]*(\[[\w\s]*\])?\s*\)\s*,?$")
SIZED = re.compile(r"(\d+)\s*'([sS]?)([bBoOdDhH])([0-9a-fA-FxXzZ?_]+)")
BASED = re.compile(r"'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+|'[01xXzZ]\b")

# operators in their fixed order
OPERATORS = [
    "== to !=", "!= to ==", "&& to ||", "|| to &&", "& to |", "| to &", "< to <=",
    "<= to <", "> to >=", ">= to >", "+ to -", "- to +", "1'b1 to 1'b0", "1'b0 to 1'b1",
    "drop !", "drop ~", "swap ?: arms", "constant +1/-1",
]


def strip_comments(text, in_block):
    out = []
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return "".join(out), True
            i = end + 2
            in_block = False
            continue
        if text.startswith("//", i):
            break
        if text.startswith("/*", i):
            in_block = True
            i += 2
            continue
        if text[i] == '"':
            end = i + 1
            while end < len(text) and text[end] != '"':
                end += 2 if text[end] == "\\" else 1
            out.append(text[i: end + 1])
            i = end + 1
            continue
        out.append(text[i])
        i += 1
    return "".join(out), in_block


def mask_literals(code):
    return BASED.sub(lambda m: m.group(0)[0] + "x" * (len(m.group(0)) - 1), code)


def depth_maps(code):
    """Paren depth at each position and whether it lies inside a part-select bracket."""
    paren = [0] * (len(code) + 1)
    in_range = [False] * (len(code) + 1)
    depth = 0
    for i, ch in enumerate(code):
        if ch in "({[":
            depth += 1
        paren[i] = depth
        if ch in ")}]":
            depth -= 1
    paren[len(code)] = depth
    stack = []
    for i, ch in enumerate(code):
        if ch == "[":
            stack.append((i, False))
        elif ch == ":" and stack:
            start, _ = stack[-1]
            stack[-1] = (start, True)
        elif ch == "]" and stack:
            start, ranged = stack.pop()
            if ranged:
                for k in range(start, i + 1):
                    in_range[k] = True
    return paren, in_range


def operand_before(code, pos):
    k = pos - 1
    while k >= 0 and code[k] == " ":
        k -= 1
    if k < 0 or not (code[k].isalnum() or code[k] in "_)]}'$"):
        return False
    word = re.search(r"(\w+)$", code[: k + 1])
    return not (word and word.group(1) in STATEMENT_KEYWORDS)


def assignment_le(code, paren):
    """Position of the '<=' that is a nonblocking assignment, or -1."""
    for match in re.finditer(r"<=|(?<![=!<>])=(?!=)", code):
        if paren[match.start()] != 0:
            continue
        if match.group(0) == "<=" and code[match.start() - 1: match.start()] != "<":
            return match.start()
        return -1
    return -1


def find_ternary(masked, paren):
    question = masked.find("?")
    if question < 0 or masked.count("?") > 1:
        return None
    base = paren[question]
    colon = -1
    for i in range(question + 1, len(masked)):
        if paren[i] < base or (masked[i] in ")]}" and paren[i] == base):
            return None
        if masked[i] == ":" and paren[i] == base and masked[i + 1: i + 2] != ":" \
                and masked[i - 1] != ":":
            colon = i
            break
    if colon < 0:
        return None
    end = -1
    for i in range(colon + 1, len(masked)):
        if masked[i] in ")]}" and paren[i] == base:
            end = i
            break
        if masked[i] in ";," and paren[i] == base:
            end = i
            break
    if end < 0:
        return None
    return question, colon, end


def mutate(code, operator):
    """The line with the first place of the operator changed, or None."""
    masked = mask_literals(code)
    paren, in_range = depth_maps(masked)

    def first(pattern, check=lambda m: True):
        for m in re.finditer(pattern, masked):
            if check(m):
                return m
        return None

    def binary(m):
        return operand_before(masked, m.start()) and not in_range[m.start()]

    if operator == "== to !=":
        m = first(r"(?<![=!<>])==(?!=)")
        return m and code[: m.start()] + "!=" + code[m.end():]
    if operator == "!= to ==":
        m = first(r"!=(?!=)")
        return m and code[: m.start()] + "==" + code[m.end():]
    if operator == "&& to ||":
        m = first(r"(?<!&)&&(?!&)")
        return m and code[: m.start()] + "||" + code[m.end():]
    if operator == "|| to &&":
        m = first(r"(?<!\|)\|\|(?!\|)")
        return m and code[: m.start()] + "&&" + code[m.end():]
    if operator == "& to |":
        m = first(r"(?<![&~])&(?![&=])", binary)
        return m and code[: m.start()] + "|" + code[m.end():]
    if operator == "| to &":
        m = first(r"(?<![|~])\|(?![|=\-])", binary)
        return m and code[: m.start()] + "&" + code[m.end():]
    if operator == "< to <=":
        m = first(r"(?<![<])<(?![<=])", binary)
        return m and code[: m.start()] + "<=" + code[m.end():]
    if operator == "<= to <":
        assign_at = assignment_le(masked, paren)
        m = first(r"(?<![<])<=", lambda m: m.start() != assign_at and binary(m))
        return m and code[: m.start()] + "<" + code[m.end():]
    if operator == "> to >=":
        m = first(r"(?<![>\-=|])>(?![>=])", binary)
        return m and code[: m.start()] + ">=" + code[m.end():]
    if operator == ">= to >":
        m = first(r"(?<![>])>=", binary)
        return m and code[: m.start()] + ">" + code[m.end():]
    if operator == "+ to -":
        m = first(r"(?<!\+)\+(?![+=:])", binary)
        return m and code[: m.start()] + "-" + code[m.end():]
    if operator == "- to +":
        m = first(r"(?<!-)-(?![\-=:>])", binary)
        return m and code[: m.start()] + "+" + code[m.end():]
    if operator in ("1'b1 to 1'b0", "1'b0 to 1'b1"):
        old, new = operator.split(" to ")
        m = re.search(r"(?<![\w'])" + re.escape(old) + r"(?!\w)", code)
        return m and code[: m.start()] + new + code[m.end():]
    if operator == "drop !":
        m = first(r"!(?!=)", lambda m: re.match(r"\s*[\w(]", masked[m.end():]) is not None)
        return m and code[: m.start()] + code[m.end():]
    if operator == "drop ~":
        m = first(r"~(?![&|^])", lambda m: re.match(r"\s*[\w(]", masked[m.end():]) is not None)
        return m and code[: m.start()] + code[m.end():]
    if operator == "swap ?: arms":
        found = find_ternary(masked, paren)
        if not found:
            return None
        question, colon, end = found
        true_arm = code[question + 1: colon]
        false_arm = code[colon + 1: end]
        if not true_arm.strip() or not false_arm.strip():
            return None

        def swap(into, text):
            lead = into[: len(into) - len(into.lstrip())]
            trail = into[len(into.rstrip()):]
            return lead + text.strip() + trail

        return code[: question + 1] + swap(true_arm, false_arm) + ":" + swap(false_arm, true_arm) + code[end:]
    if operator == "constant +1/-1":
        return bump_constant(code, masked, in_range)
    raise ValueError(operator)


def bump_constant(code, masked, in_range):
    for m in SIZED.finditer(code):
        width, signed, base, digits = m.groups()
        if width == "1" and base in "bB" or in_range[m.start()]:
            continue
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        try:
            value = int(digits.replace("_", ""), radix)
        except ValueError:
            continue
        value = value + 1 if value + 1 < (1 << int(width)) else value - 1
        text = {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:x}"}[radix].format(value)
        if digits.isupper():
            text = text.upper()
        return code[: m.start()] + f"{width}'{signed}{base}{text}" + code[m.end():]
    for m in re.finditer(r"(?<![\w'.$#])\d+(?![\w'.{])", masked):
        if in_range[m.start()] or re.match(r"\s*\)\s*'", masked[m.end():]):
            continue
        value = int(m.group(0))
        return code[: m.start()] + str(value + 1) + code[m.end():]
    return None


def control_line(code):
    stripped = code.strip()
    if CONDITION.match(stripped) or re.search(r"\bif\s*\(", stripped):
        return True
    assign = re.search(r"<=|(?<![=!<>])=(?!=)", stripped)
    target = stripped[: assign.start()] if assign else stripped
    target = re.sub(r"^assign\s+", "", target)
    target = re.sub(r"^\w+\s*:\s*(?!:)", "", target)
    names = re.findall(r"[A-Za-z_]\w*", target if assign else stripped)
    parts = [re.sub(r"\d+$", "", p.lower()) for name in names for p in name.split("_")]
    words = [p for p in parts if p not in ("q", "d", "i", "o", "n", "ni", "")]
    return bool(set(parts) & CONTROL_WORDS) or bool(words and words[-1] in CONTROL_LAST_WORDS)


def logic_lines(path):
    """Lines of logic of one file as (line number, text, code, first line of the statement)."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    result = []
    in_block = False
    skip_stack = []
    in_module = False
    in_header = False
    header_depth = 0
    skip_until_semicolon = False
    skip_block_depth = 0
    skip_until = None
    head = None
    for number, text in enumerate(lines, 1):
        code, in_block = strip_comments(text, in_block)
        stripped = code.strip()
        if not stripped:
            continue

        # preprocessor
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                excluded = name == "SYNTHESIS" and kind == "ifndef"
                skip_stack.append([name == "SYNTHESIS", excluded])
            elif kind in ("else", "elsif") and skip_stack:
                entry = skip_stack[-1]
                if entry[0]:
                    entry[1] = not entry[1]
            elif kind == "endif" and skip_stack:
                skip_stack.pop()
            continue
        if any(entry[1] for entry in skip_stack):
            continue
        if stripped.startswith("`"):
            continue

        # module scope
        if re.match(r"^module\b", stripped):
            in_module = True
            in_header = True
            header_depth = 0
        if in_header:
            for ch in stripped:
                header_depth += ch == "("
                header_depth -= ch == ")"
            if header_depth == 0 and stripped.endswith(";"):
                in_header = False
            continue
        if re.match(r"^endmodule\b", stripped):
            in_module = False
            continue
        if not in_module:
            continue

        # multi-line constructs that hold no logic
        if skip_until:
            if re.search(skip_until, stripped):
                skip_until = None
            continue
        if skip_block_depth:
            skip_block_depth += len(re.findall(r"\bbegin\b", stripped))
            skip_block_depth -= len(re.findall(r"\bend\b", stripped))
            continue
        if skip_until_semicolon:
            if re.search(r";\s*$", stripped):
                skip_until_semicolon = False
            continue
        if re.match(r"^(property|sequence)\b", stripped):
            skip_until = r"\bend(property|sequence)\b"
            continue
        if re.match(r"^(initial|final)\b", stripped):
            opened = len(re.findall(r"\bbegin\b", stripped)) - len(re.findall(r"\bend\b", stripped))
            if opened > 0:
                skip_block_depth = opened
            elif not stripped.endswith(";"):
                skip_until_semicolon = True
            continue
        if ASSERTION.search(stripped) or stripped.startswith("$"):
            if not stripped.endswith(";"):
                skip_until_semicolon = True
            continue
        if re.match(r"^typedef\b", stripped):
            if not stripped.endswith(";") or stripped.count("{") > stripped.count("}"):
                skip_until = r"^\}.*;$"
            continue

        # declarations and structure
        first_word = re.match(r"^(\w+)", stripped)
        if first_word and first_word.group(1) in DECL_KEYWORDS:
            if not stripped.endswith(";") and first_word.group(1) not in ("function", "task"):
                skip_until_semicolon = True
            continue
        if DECLARATION.match(stripped) and first_word and first_word.group(1) not in STATEMENT_KEYWORDS:
            continue
        if re.match(r"^for\s*\(", stripped) or re.match(r"^always", stripped):
            continue
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)", stripped):
            continue
        if WIRING.match(stripped) or re.match(r"^\.\w+\s*\(\s*\w*\s*\)\s*\)?\s*[,;(]?$", stripped):
            continue
        rest = re.sub(r"\b(begin|end|else|endcase|endfunction|endtask|endgenerate|generate)\b(\s*:\s*\w+)?",
                      "", stripped)
        rest = re.sub(r"^\)?\s*\w*\s*\(?\s*$", "", rest) if re.match(r"^\)", rest) else rest
        if not re.search(r"\w", rest) or re.match(r"^\w+\s*#?\s*\($", rest):
            continue
        result.append((number, text, code, head or code))
        head = None if re.search(r"(;|\bbegin|\bend|\bendcase|\belse|:\s*\w+)\s*$", stripped) else (head or code)
    return result


def read_units(path):
    units = []
    with open(path) as handle:
        for row in handle:
            if row.startswith("#") or not row.strip():
                continue
            unit, test, files = row.rstrip("\n").split("\t")
            paths = []
            for pattern in files.split():
                found = sorted(glob.glob(os.path.join(ROOT, pattern)))
                if not found:
                    sys.exit(f"unit {unit}: no file matches {pattern}")
                paths += [os.path.relpath(p, ROOT) for p in found]
            units.append((unit, test, paths))
    return units


def candidates(units):
    found = {}
    for unit, test, paths in units:
        logic = 0
        rows = []
        for path in paths:
            for number, text, code, head in logic_lines(os.path.join(ROOT, path)):
                logic += 1
                code = code.rstrip()
                if not text.startswith(code) or '"' in code or "\t" in text:
                    continue
                ops = [op for op in OPERATORS if mutate(code, op)]
                if ops:
                    klass = "control" if control_line(head) else "data"
                    rows.append({"unit": unit, "test": test, "file": path, "line": number,
                                 "text": text, "code": code, "class": klass, "ops": ops})
        found[unit] = {"logic": logic, "rows": rows}
    return found


def random_source(seed, label, size):
    chunks = []
    counter = 0
    while sum(len(c) for c in chunks) < size:
        chunks.append(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())
        counter += 1
    handle = tempfile.NamedTemporaryFile(prefix="cmb_draw_", delete=False)
    handle.write(b"".join(chunks))
    handle.close()
    return handle.name


def shuffle(items, seed, label, count=None):
    source = random_source(seed, label, max(65536, 64 * len(items)))
    try:
        command = ["shuf", f"--random-source={source}"]
        if count is not None:
            command += ["-n", str(count)]
        result = subprocess.run(command, input="".join(i + "\n" for i in items), text=True,
                                capture_output=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.split("\n")[:-1]


def largest_remainder(total, weights, caps):
    share = {k: 0 for k in weights}
    weight_sum = sum(weights.values())
    if weight_sum == 0:
        return share
    exact = {k: total * w / weight_sum for k, w in weights.items()}
    for k in weights:
        share[k] = min(int(exact[k]), caps[k])
    while sum(share.values()) < total:
        open_keys = [k for k in weights if share[k] < caps[k]]
        if not open_keys:
            sys.exit("not enough candidate lines for the requested count")
        best = max(open_keys, key=lambda k: (exact[k] - share[k], weights[k], k))
        share[best] += 1
    return share


def split_classes(shares, found, control_total):
    ctrl_caps = {u: sum(r["class"] == "control" for r in found[u]["rows"]) for u in shares}
    data_caps = {u: len(found[u]["rows"]) - ctrl_caps[u] for u in shares}
    control = {}
    for unit, share in shares.items():
        low = max(0, share - data_caps[unit])
        high = min(share, ctrl_caps[unit])
        if low > high:
            sys.exit(f"unit {unit}: too few candidate lines for {share} rows")
        control[unit] = min(max(share // 2, low), high)

    def ratio(unit):
        return ctrl_caps[unit] / max(1, ctrl_caps[unit] + data_caps[unit])

    while sum(control.values()) != control_total:
        grow = sum(control.values()) < control_total
        movable = [u for u in shares
                   if (grow and control[u] < min(shares[u], ctrl_caps[u]))
                   or (not grow and control[u] > max(0, shares[u] - data_caps[u]))]
        if not movable:
            sys.exit("cannot reach the control and data split")
        pick = max(movable, key=ratio) if grow else min(movable, key=ratio)
        control[pick] += 1 if grow else -1
    return control


def pick_operator(row, seed, label):
    return shuffle(row["ops"], seed, label, count=1)[0]


def read_table(path):
    comments, rows = [], []
    with open(path) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if line.startswith("#"):
                comments.append(line)
            elif line.strip() and line.split("\t")[0] != "id":
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return comments, rows


def write_table(path, comments, rows):
    with open(path, "w") as handle:
        for line in comments:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def make_rows(picked, first_id, seed, draw):
    rows = []
    for offset, cand in enumerate(picked):
        ident = f"m{first_id + offset:02d}"
        operator = pick_operator(cand, seed, f"op:{draw}:{cand['file']}:{cand['line']}")
        new_text = mutate(cand["code"], operator) + cand["text"][len(cand["code"]):]
        rows.append({"id": ident, "unit": cand["unit"], "file": cand["file"], "line": cand["line"],
                     "class": cand["class"], "old": cand["text"].strip(), "new": new_text.strip(),
                     "test": cand["test"], "status": "drawn"})
    return rows


def walk(order, quota, by_key):
    picked = []
    for key in order:
        cand = by_key[key]
        slot = (cand["unit"], cand["class"])
        if quota.get(slot, 0) > 0:
            quota[slot] -= 1
            picked.append(cand)
    if any(quota.values()):
        sys.exit(f"draw left quota unfilled: {quota}")
    return picked


def add_across(args, chosen, found, comments, rows):
    """Append rows over several units in proportion to their logic lines, half in control."""
    draw = 1 + sum(1 for c in comments if re.match(r"# draw \d+:", c))
    taken = {(r["file"], int(r["line"])) for r in rows} | {(r["file"], r["old"]) for r in rows}
    pools = {u: {"logic": found[u]["logic"],
                 "rows": [r for r in found[u]["rows"]
                          if (r["file"], r["line"]) not in taken
                          and (r["file"], r["text"].strip()) not in taken]} for u in chosen}
    weights = {u: pools[u]["logic"] for u in chosen}
    caps = {u: len(pools[u]["rows"]) for u in chosen}
    shares = largest_remainder(args.add, weights, caps)
    control = split_classes(shares, pools, args.add // 2)
    quota = {}
    for unit in shares:
        quota[(unit, "control")] = control[unit]
        quota[(unit, "data")] = shares[unit] - control[unit]
    by_key = {f"{r['file']}:{r['line']}": r for u in chosen for r in pools[u]["rows"]}
    order = shuffle(list(by_key), args.seed, f"draw:{draw}")
    removed = [int(m.group(1)) for c in comments for m in re.finditer(r"\bm(\d+)\b", c)
               if re.search(r"\bremoved\b", c)]
    first_id = 1 + max([int(r["id"][1:]) for r in rows] + removed + [0])
    new_rows = make_rows(walk(order, quota, by_key), first_id, args.seed, draw)
    summary = ", ".join(f"{u} {shares[u]}" for u in shares)
    comments.append(f"# draw {draw}: --seed {args.seed} --add {args.add} --unit {args.unit} ({summary})")
    write_table(args.table, comments, rows + new_rows)
    print(f"{len(new_rows)} rows added to {os.path.relpath(args.table, ROOT)}: {summary}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(HERE, "units.tsv"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--add", type=int, help="append this many rows of one unit")
    parser.add_argument("--unit", help="unit of an --add draw, or several separated by commas")
    parser.add_argument("--list", action="store_true", help="show the candidate lines and stop")
    args = parser.parse_args()

    units = read_units(args.units)
    found = candidates(units)
    if args.list:
        for unit, info in found.items():
            ctrl = sum(r["class"] == "control" for r in info["rows"])
            print(f"{unit:8} {info['logic']:5} logic lines, {len(info['rows']):4} candidates "
                  f"({ctrl} control, {len(info['rows']) - ctrl} data)")
            for r in info["rows"]:
                print(f"  {r['class']:7} {r['file']}:{r['line']}: {r['code'].strip()}  [{', '.join(r['ops'])}]")
        return 0

    if args.add is None:
        if os.path.exists(args.table):
            sys.exit(f"{args.table} exists: later draws only add rows (--add N --unit U)")
        weights = {u: found[u]["logic"] for u in found}
        caps = {u: len(found[u]["rows"]) for u in found}
        shares = largest_remainder(args.total, weights, caps)
        control = split_classes(shares, found, args.total // 2)
        quota = {}
        for unit in shares:
            quota[(unit, "control")] = control[unit]
            quota[(unit, "data")] = shares[unit] - control[unit]
        pool = [r for u in found for r in found[u]["rows"]]
        by_key = {f"{r['file']}:{r['line']}": r for r in pool}
        order = shuffle(list(by_key), args.seed, "draw:1")
        rows = make_rows(walk(order, quota, by_key), 1, args.seed, 1)
        summary = ", ".join(f"{u} {shares[u]}" for u in shares)
        comments = HEADER + [f"# draw 1: --seed {args.seed} --total {args.total} ({summary})"]
        write_table(args.table, comments, rows)
        print(f"{len(rows)} rows written to {os.path.relpath(args.table, ROOT)}: {summary}")
        return 0

    chosen = (args.unit or "").split(",")
    if not args.unit or any(u not in found for u in chosen):
        sys.exit("--add needs --unit with one or more, comma-separated, of: " + " ".join(found))
    comments, rows = read_table(args.table)
    if len(chosen) > 1:
        return add_across(args, chosen, found, comments, rows)
    draw = 1 + sum(1 for c in comments if re.match(r"# draw \d+:", c))
    taken = {(r["file"], int(r["line"])) for r in rows} | {(r["file"], r["old"]) for r in rows}
    pool = [r for r in found[args.unit]["rows"]
            if (r["file"], r["line"]) not in taken and (r["file"], r["text"].strip()) not in taken]
    have_control = sum(r["class"] == "control" for r in rows)
    control = (args.add + (1 if have_control <= len(rows) - have_control else 0)) // 2
    ctrl_pool = sum(r["class"] == "control" for r in pool)
    control = min(max(control, args.add - (len(pool) - ctrl_pool)), ctrl_pool)
    quota = {(args.unit, "control"): control, (args.unit, "data"): args.add - control}
    by_key = {f"{r['file']}:{r['line']}": r for r in pool}
    order = shuffle(list(by_key), args.seed, f"draw:{draw}")
    # ids of removed rows are never given out again
    removed = [int(m.group(1)) for c in comments for m in re.finditer(r"\bm(\d+)\b", c)
               if re.search(r"\bremoved\b", c)]
    first_id = 1 + max([int(r["id"][1:]) for r in rows] + removed + [0])
    new_rows = make_rows(walk(order, quota, by_key), first_id, args.seed, draw)
    comments.append(f"# draw {draw}: --seed {args.seed} --add {args.add} --unit {args.unit}")
    write_table(args.table, comments, rows + new_rows)
    print(f"{len(new_rows)} rows added to {os.path.relpath(args.table, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
