#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CROSSINGS = ("tck_to_clk", "clk_to_tck")
HUB_LEGS = ("tdo return", "tms forward", "link launch")

CORNER_LINE = re.compile(r"corner (\w+) setup (-?\d+\.\d+) hold (-?\d+\.\d+) ports (-?\d+\.\d+|none)$")
UNROUTED_LINE = re.compile(r"unrouted nets (\d+)$")
PATH_LINE = re.compile(
    r"(port path|tdo return|tms forward|link launch) (\w+) "
    r"(?:(none)|slack (-?\d+\.\d+) delay (-?\d+\.\d+) from (\S+) to (\S+))$"
)
CROSSING_LINE = re.compile(
    r"crossing (\w+) (\w+) slack (-?\d+\.\d+|none) endpoints (\d+)(?: from (\S+) to (\S+))?$"
)
PORT_LINE = re.compile(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);$")
DELAY_LINE = re.compile(
    r"set_(input|output)_delay -?[\d.]+ -clock \[get_clocks \{\w+\}\]"
    r"(?: -clock_fall)? -(min|max) -add_delay \[get_ports \{(\S+)\}\]$"
)
DRC_DETAILS = ("srcs:", "bbox", "comment:", "congestion")
CLOCK_PORT = re.compile(r"create_clock .*\[get_ports \{(\S+)\}\]$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def corner_figures(path):
    figures = {"crossings": {}}
    for line in read(path):
        if match := CORNER_LINE.match(line):
            ports = None if match[4] == "none" else float(match[4])
            figures[match[1]] = (float(match[2]), float(match[3]), ports)
        elif match := UNROUTED_LINE.match(line):
            figures["unrouted nets"] = int(match[1])
        elif match := PATH_LINE.match(line):
            if match[3]:
                figures.setdefault(match[1], {})[match[2]] = None
            else:
                figures.setdefault(match[1], {})[match[2]] = (
                    float(match[4]), float(match[5]), match[6], match[7]
                )
        elif line == "crossing none":
            figures["no crossings"] = True
        elif match := CROSSING_LINE.match(line):
            slack = None if match[3] == "none" else float(match[3])
            figures["crossings"][(match[1], match[2])] = (slack, int(match[4]), match[5], match[6])
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    for key in (*CORNERS, "unrouted nets"):
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    return figures


# every path between TCK and the engine clock, at both corners, under its bound
def crossing_failures(design, figures, has_tap):
    crossings = figures["crossings"]
    if not has_tap:
        if crossings or "no crossings" not in figures:
            return [f"{design}: crossing lines do not match a design without TCK"]
        return []
    if "no crossings" in figures:
        return [f"{design}: has tck_i, but the report found no TCK clock"]
    failures = []
    for corner in CORNERS:
        for name in CROSSINGS:
            if (corner, name) not in crossings:
                failures.append(f"{design}: no crossing line for {name} at {corner}")
                continue
            slack, endpoints, start, end = crossings[(corner, name)]
            if slack is None or endpoints == 0:
                failures.append(f"{design}: no timed crossing path for {name} at {corner}")
            elif slack < 0:
                failures.append(f"{design}: {name} at {corner} misses by {-slack} ps ({start} to {end})")
    return failures


# the worst port path matches the port figure, and a hub times every leg of its scan path
def path_failures(design, figures, is_hub):
    failures = []
    for corner in CORNERS:
        ports = figures[corner][2]
        path = figures.get("port path", {}).get(corner)
        if ports is not None and (path is None or abs(path[0] - ports) > 0.1):
            failures.append(f"{design}: no port path line at {corner} for the port slack {ports}")
        if not is_hub:
            continue
        for leg in HUB_LEGS:
            found = figures.get(leg, {}).get(corner)
            if found is None:
                failures.append(f"{design}: no {leg} path at {corner}")
            elif found[0] < 0:
                slack, _, start, end = found
                failures.append(f"{design}: {leg} at {corner} misses by {-slack} ps ({start} to {end})")
    return failures


def worst_crossing(figures, corner):
    slacks = [
        figures["crossings"][(corner, name)][0]
        for name in CROSSINGS
        if (corner, name) in figures["crossings"]
    ]
    slacks = [slack for slack in slacks if slack is not None]
    return min(slacks) if slacks else None


def metrics(path, keys):
    try:
        values = json.loads("\n".join(read(path)))
        return [values[key] for key in keys]
    except (ValueError, KeyError) as error:
        raise ReportError(f"{path}: no {error}")


# the router's report holds one block per violation, opened by its type
def drc_count(path, metrics_path):
    count = 0
    for line in read(path):
        text = line.strip()
        if text.startswith("violation type:"):
            count += 1
        elif text and not text.startswith(DRC_DETAILS):
            raise ReportError(f"{path}: cannot parse '{line}'")
    (routed,) = metrics(metrics_path, ["detailedroute__route__drc_errors"])
    if routed != count:
        raise ReportError(f"{path}: {count} violations, the router counted {routed}")
    return count


# the worst slack over the corners must be the one of the flow's final report
def final_figures(path, figures):
    setup, hold, cells, area = metrics(path, [
        "finish__timing__setup__ws",
        "finish__timing__hold__ws",
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area__stdcell",
    ])
    for side, worst in ((0, setup), (1, hold)):
        if abs(min(figures[corner][side] for corner in CORNERS) - worst) > 0.1:
            raise ReportError(f"{path}: worst slack {worst} is not that of the corners")
    return cells, area


def netlist_ports(path, design):
    ports = []
    inside = False
    for line in read(path):
        if line.startswith(f"module {design} "):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        elif inside and (match := PORT_LINE.match(line)):
            if match[2] is None:
                ports.append(match[4])
            else:
                high, low = int(match[2]), int(match[3])
                step = 1 if high >= low else -1
                ports += [f"{match[4]}[{bit}]" for bit in range(low, high + step, step)]
    if not ports:
        raise ReportError(f"{path}: no ports of {design}")
    return ports


# ports of the final constraints that lack a minimum or a maximum delay
def ports_without_delays(sdc_path, ports):
    clocks = set()
    delays = {}
    recovery_off = False
    for line in read(sdc_path):
        if match := CLOCK_PORT.match(line):
            clocks.add(match[1])
        elif match := DELAY_LINE.match(line):
            delays.setdefault(match[3], set()).add(match[2])
        elif line.startswith("set_input_delay") or line.startswith("set_output_delay"):
            raise ReportError(f"{sdc_path}: cannot parse '{line}'")
        elif re.match(r"set sta_recovery_removal_checks_enabled 0", line):
            recovery_off = True
    missing = [
        port for port in ports if port not in clocks and delays.get(port) != {"min", "max"}
    ]
    return missing, recovery_off


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    failures = []
    rows = []
    details = []
    for design in args.designs:
        base = f"asap7/{design}/base"
        work = Path(args.build) / design
        reports = work / "reports" / base
        logs = work / "logs" / base
        results = work / "results" / base
        try:
            figures = corner_figures(reports / "6_corners.rpt")
            drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.json")
            cells, area = final_figures(logs / "6_report.json", figures)
            ports = netlist_ports(results / "6_final.v", design)
            missing, recovery_off = ports_without_delays(results / "6_final.sdc", ports)
        except ReportError as error:
            failures.append(str(error))
            continue

        details.append((design, figures))
        failures += crossing_failures(design, figures, "tck_i" in ports)
        failures += path_failures(design, figures, any(port.startswith("port_tdo_i") for port in ports))
        if missing:
            failures.append(f"{design}: no minimum and maximum delay on {', '.join(missing[:8])}")
        if recovery_off:
            failures.append(f"{design}: recovery and removal checks are off in the final constraints")
        if figures["unrouted nets"]:
            failures.append(f"{design}: {figures['unrouted nets']} unrouted nets")
        if drc:
            failures.append(f"{design}: {drc} router DRC violations")
        for corner in CORNERS:
            setup, hold, ports = figures[corner]
            if setup < 0 or hold < 0:
                failures.append(f"{design}: {corner} setup {setup} ps, hold {hold} ps")
            crossing = worst_crossing(figures, corner)
            rows.append(
                (design, corner, setup, hold, ports, crossing, figures["unrouted nets"], drc, cells,
                 area)
            )

    print(f"{'design':<18}{'corner':<8}{'setup WNS':>11}{'hold WNS':>10}{'port paths':>12}"
          f"{'crossings':>12}{'unrouted':>10}{'DRC':>6}{'cells':>8}{'area um2':>10}")
    for design, corner, setup, hold, ports, crossing, unrouted, drc, cells, area in rows:
        ports = "none" if ports is None else f"{ports:.1f} ps"
        crossing = "none" if crossing is None else f"{crossing:.1f} ps"
        print(f"{design:<18}{corner:<8}{setup:>8.1f} ps{hold:>7.1f} ps{ports:>12}{crossing:>12}"
              f"{unrouted:>10}{drc:>6}{cells:>8}{area:>10.1f}")
    for design, figures in details:
        for kind in ("port path", *HUB_LEGS):
            for corner, path in sorted(figures.get(kind, {}).items()):
                if path is not None:
                    slack, delay, start, end = path
                    print(f"{design} {kind} {corner}: slack {slack:.1f} ps, delay {delay:.1f} ps, "
                          f"{start} to {end}")
        for (corner, name), (slack, endpoints, start, end) in sorted(figures["crossings"].items()):
            if slack is not None:
                print(f"{design} crossing {name} {corner}: slack {slack:.1f} ps over {endpoints} "
                      f"endpoints, worst {start} to {end}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
