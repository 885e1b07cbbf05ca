#!/usr/bin/env python3
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
CLOCKS_LINE = re.compile(r"clocks( \S+)+$")
CLOCK_LINE = re.compile(rf"clock (\S+)\s+period\s+{NUMBER} ps  worst setup slack (\S+) ps$")
PORTS_LINE = re.compile(r"ports (?:worst setup slack (\S+) ps|(no path) from an input to an output)$")
CROSSING_LINE = re.compile(r"crossing (\w+) worst setup slack (\S+) ps, (\d+) endpoints$")
CROSSINGS = ("tck_to_clk", "clk_to_tck")


def slack(text):
    return float(text) if re.fullmatch(NUMBER, text) else None


def check(path, top):
    failures = []
    notes = []
    if not path.is_file():
        return [f"{path}: missing"], notes
    lines = path.read_text().splitlines()
    if not lines or not CLOCKS_LINE.match(lines[0]):
        return [f"{path}: no list of clocks"], notes

    clocks = lines[0].split()[1:]
    seen = {}
    for line in lines[1:]:
        if match := CLOCK_LINE.match(line):
            seen[f"clock {match[1]}"] = (match[2], None)
        elif match := PORTS_LINE.match(line):
            seen["ports"] = (match[1] or "none", None)
        elif match := CROSSING_LINE.match(line):
            seen[f"crossing {match[1]}"] = (match[2], int(match[3]))
        else:
            failures.append(f"{path}: cannot parse '{line}'")

    needed = [f"clock {name}" for name in clocks] + ["ports"]
    if "clk_i" not in clocks:
        failures.append(f"{top}: no clock clk_i")
    if "tck_i" in clocks:
        needed += [f"crossing {name}" for name in CROSSINGS]

    for key in needed:
        if key not in seen:
            failures.append(f"{top}: no '{key}' line")
            continue
        text, endpoints = seen[key]
        value = slack(text)
        if key == "ports" and text == "none":
            notes.append(f"{top}: no path from an input to an output")
        elif value is None:
            failures.append(f"{top}: {key} slack '{text}' is no number")
        elif value < 0:
            failures.append(f"{top}: {key} worst setup slack {value} ps")
        if endpoints == 0:
            failures.append(f"{top}: {key} has no timed endpoint")
    return failures, notes


def main():
    if len(sys.argv) != 3:
        print("usage: synth_slack.py CLOCKS_RPT TOP")
        return 1
    failures, notes = check(Path(sys.argv[1]), sys.argv[2])
    for note in notes:
        print(f"synth: {note}")
    for failure in failures:
        print(f"synth: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
