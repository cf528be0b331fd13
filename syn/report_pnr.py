#!/usr/bin/env python3
"""Print the sign-off figures of a finished layout and fail when one is missing or out of bounds."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK_LINE = re.compile(r"^slack (\S+) (setup|hold) worst (\S+) total (\S+)$")
GATE_LINE = re.compile(r"^clock_gate_(setup|hold) (\S+) timed (\d+) worst (\S+)$")
TREE_LINE = re.compile(r"^clock_tree (\S+) min (\S+) max (\S+) skew (\S+) "
                       r"min_sink (\S+) max_sink (\S+)$")
IO_LATENCY_LINE = re.compile(r"^io_latency (early|late) (\S+)$")
DRT_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)


def fail(message):
    sys.exit(f"report_pnr: FAIL {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(encoding="utf-8", errors="replace")


def number(text, what):
    try:
        return float(text)
    except ValueError:
        fail(f"{what} is not a number: {text!r}")


def parse_signoff(path):
    figures = {}
    slack = {}
    gates = {}
    trees = {}
    io_latency = {}
    ended = False
    for line in read(path).splitlines():
        line = line.strip()
        if not line or line.startswith("unrouted_net "):
            continue
        if line == "end":
            ended = True
            continue
        match = SLACK_LINE.match(line)
        if match:
            corner, check, worst, total = match.groups()
            slack[(corner, check)] = (number(worst, f"{corner} {check} worst slack"),
                                      number(total, f"{corner} {check} total slack"))
            continue
        match = GATE_LINE.match(line)
        if match:
            check, corner, timed, worst = match.groups()
            gates[(corner, check)] = (int(timed), worst)
            continue
        match = TREE_LINE.match(line)
        if match:
            corner, low, high, skew, low_sink, high_sink = match.groups()
            trees[corner] = {
                "min": number(low, f"{corner} minimum insertion delay"),
                "max": number(high, f"{corner} maximum insertion delay"),
                "skew": number(skew, f"{corner} skew"),
                "min_sink": low_sink,
                "max_sink": high_sink,
            }
            continue
        match = IO_LATENCY_LINE.match(line)
        if match:
            kind, value = match.groups()
            if value == "none":
                fail(f"the constraints set no {kind} source latency on clk_io ({path})")
            io_latency[kind] = number(value, f"{kind} source latency of clk_io")
            continue
        key, _, value = line.partition(" ")
        if key in ("std_cells", "macros", "physical_cells", "nets_routed", "nets_unrouted",
                   "clock_gates"):
            figures[key] = int(number(value, key))
        elif key == "die_area_um2":
            figures[key] = number(value, key)
        elif key == "die_um":
            figures[key] = value
        else:
            fail(f"unparsed line in {path}: {line}")
    if not ended:
        fail(f"{path} is cut short (no end line)")
    for key in ("std_cells", "macros", "die_area_um2", "die_um", "nets_routed", "nets_unrouted",
                "clock_gates"):
        if key not in figures:
            fail(f"no {key} in {path}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                fail(f"no {check} slack at corner {corner} in {path}")
            if (corner, check) not in gates:
                fail(f"no clock gate {check} check at corner {corner} in {path}")
        if corner not in trees:
            fail(f"no clock tree insertion delay at corner {corner} in {path}")
    for kind in ("early", "late"):
        if kind not in io_latency:
            fail(f"no {kind} source latency of clk_io in {path}")
    return figures, slack, gates, trees, io_latency


def router_violations(log_path, drc_path):
    counts = DRT_LINE.findall(read(log_path))
    if not counts:
        fail(f"no violation count from the detailed router in {log_path}")
    violations = int(counts[-1])
    listed = sum(1 for line in read(drc_path).splitlines() if DRC_ENTRY.match(line))
    if listed != violations:
        fail(f"the router log gives {violations} violations and {drc_path} lists {listed}")
    return violations


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report_pnr.py <reports dir> <logs dir>")
    reports, logs = Path(sys.argv[1]), Path(sys.argv[2])
    figures, slack, gates, trees, io_latency = parse_signoff(reports / "6_yd_signoff.rpt")
    violations = router_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt")

    # Cross-check the counts with the flow's own metrics
    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read(metrics_path))
    except json.JSONDecodeError as error:
        fail(f"{metrics_path} does not parse: {error}")
    for key, mine in (("finish__design__instance__count__macros", figures["macros"]),
                      ("finish__design__die__area", figures["die_area_um2"])):
        if key not in metrics:
            fail(f"no {key} in {metrics_path}")
        if abs(float(metrics[key]) - mine) > 0.5:
            fail(f"{key} is {metrics[key]} in the flow's metrics and {mine} in the sign-off report")

    # Print the figures
    rows = [
        ("standard cells", f"{figures['std_cells']:,}"),
        ("macros", f"{figures['macros']}"),
        ("die", f"{figures['die_um'].replace(' ', ' x ')} um, {figures['die_area_um2']:,.1f} um2"),
        ("nets routed", f"{figures['nets_routed']:,}"),
        ("nets unrouted", f"{figures['nets_unrouted']}"),
        ("router DRC violations", f"{violations}"),
    ]
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slack[(corner, check)]
            rows.append((f"{check} slack {corner}", f"worst {worst:.2f} ps, total {total:.2f} ps"))
    rows.append(("clock gates", f"{figures['clock_gates']}"))
    for corner in CORNERS:
        for check in CHECKS:
            timed, worst = gates[(corner, check)]
            text = f"{timed} timed, worst {worst} ps" if figures["clock_gates"] else "none in design"
            rows.append((f"clock gate {check} {corner}", text))
    rows.append(("clk_io source latency", f"early {io_latency['early']:.2f} ps, "
                                          f"late {io_latency['late']:.2f} ps"))
    for corner in CORNERS:
        tree = trees[corner]
        rows.append((f"clock tree {corner}", f"min {tree['min']:.2f} ps ({tree['min_sink']}), "
                                            f"max {tree['max']:.2f} ps ({tree['max_sink']}), "
                                            f"skew {tree['skew']:.2f} ps"))
    for label, value in rows:
        print(f"report_pnr: {label:<24} {value}")

    # Check the bounds
    problems = []
    if figures["std_cells"] <= 0 or figures["nets_routed"] <= 0 or figures["die_area_um2"] <= 0:
        problems.append("empty design")
    if figures["nets_unrouted"]:
        problems.append(f"{figures['nets_unrouted']} unrouted nets")
    if violations:
        problems.append(f"{violations} router DRC violations")
    for (corner, check), (worst, total) in slack.items():
        if worst < 0 or total < 0:
            problems.append(f"negative {check} slack at {corner} "
                            f"(worst {worst:.2f} ps, total {total:.2f} ps)")
    for (corner, check), (timed, worst) in gates.items():
        if timed != figures["clock_gates"]:
            problems.append(f"{figures['clock_gates'] - timed} clock gate enables untimed "
                            f"for {check} at {corner}")
        if figures["clock_gates"] and (worst == "none" or number(worst, "clock gate slack") < 0):
            problems.append(f"clock gate {check} at {corner} fails ({worst})")
    # The port clock must bracket the tree at every corner
    for corner in CORNERS:
        tree = trees[corner]
        if tree["min"] > tree["max"] or abs(tree["max"] - tree["min"] - tree["skew"]) > 0.02:
            problems.append(f"clock tree figures at {corner} disagree (min {tree['min']:.2f}, "
                            f"max {tree['max']:.2f}, skew {tree['skew']:.2f} ps)")
        if io_latency["early"] > tree["min"]:
            problems.append(f"early clk_io latency {io_latency['early']:.2f} ps is above the "
                            f"shortest insertion delay {tree['min']:.2f} ps at {corner}")
        if io_latency["late"] < tree["max"]:
            problems.append(f"late clk_io latency {io_latency['late']:.2f} ps is below the "
                            f"longest insertion delay {tree['max']:.2f} ps at {corner}")
    if problems:
        fail("; ".join(problems))
    print("report_pnr: PASS")


if __name__ == "__main__":
    main()
