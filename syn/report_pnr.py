#!/usr/bin/env python3
"""Print the sign-off figures of a finished layout and fail when one is missing or out of bounds."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
# Pins of each kind of timed path and the count they are checked against
PATH_KINDS = {"clock_gate": "clock_gates", "port_input": "port_inputs", "port_output": "port_outputs"}
# Input bits that the constraints of a build set a false path from. The
# corner report times rst_ni as data in every build but yd_pf, while
# syn/constraint.sdc also frees it in the synchronizer built alone.
FALSE_PATH_INPUTS = {"yd_reset_sync": {"rst_ni"}}

SIGNOFF_LINES = {
    "design": r"design (\S+)",
    "count": r"(std_cells|macros|physical_cells|nets_routed|nets_unrouted|clock_gates|"
             r"port_inputs|port_inputs_unloaded|port_outputs|port_outputs_constant) (\d+)",
    "die": r"die_um (\S+) (\S+)",
    "area": r"die_area_um2 (\S+)",
    "slack": r"slack (WC|BC) (setup|hold) worst (\S+) total (\S+)",
    "paths": r"(clock_gate|port_input|port_output)_(setup|hold) (WC|BC) timed (\d+) worst (\S+)",
    "untimed": r"untimed_(clock_gate|port_input|port_output) (setup|hold) (WC|BC) (\S+)",
    "unrouted": r"unrouted_net (\S+)",
    "unloaded": r"unloaded_input (\S+)",
    "constant": r"constant_output (\S+)",
    "drive": r"port_drive (WC|BC) inputs (\d+) undriven (\d+) sample (\S+) slew (\S+)",
    "undriven": r"undriven_input (WC|BC) (\S+)",
    "load": r"port_load outputs (\d+) unloaded (\d+) sample (\S+) min (\S+) max (\S+)",
    "unloaded_output": r"unloaded_output (\S+)",
    "macro_arc": r"macro_arc (WC|BC) macros (\d+) same (\d+) sample (\S+) delay_ns (\S+)",
    "typical_macro": r"typical_macro (\S+)",
    "reference": r"reference_pin (\S+)",
    "reference_cell": r"reference_cell (\S+) (\S+)",
    "tree": r"clock_tree (WC|BC) min (\S+) max (\S+) skew (\S+) min_sink (\S+) max_sink (\S+) "
            r"reference (\S+) (\S+)",
    "end": r"end",
}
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
    lines = {kind: [] for kind in SIGNOFF_LINES}
    for line in read(path).splitlines():
        line = line.strip()
        for kind, pattern in SIGNOFF_LINES.items():
            match = re.fullmatch(pattern, line)
            if match:
                lines[kind].append(match.groups())
                break
        else:
            if line:
                fail(f"unparsed line in {path}: {line}")
    if not lines["end"]:
        fail(f"{path} is cut short (no end line)")

    counts = {key: int(value) for key, value in lines["count"]}
    paths = {(kind, check, corner): (int(timed), worst)
             for kind, check, corner, timed, worst in lines["paths"]}
    figures = {
        "design": lines["design"][0][0] if len(lines["design"]) == 1 else None,
        "counts": counts,
        "die": lines["die"][0] if lines["die"] else None,
        "area": number(lines["area"][0][0], "die area") if lines["area"] else None,
        "slack": {(corner, check): (number(worst, f"{corner} {check} worst slack"),
                                    number(total, f"{corner} {check} total slack"))
                  for corner, check, worst, total in lines["slack"]},
        "paths": paths,
        "untimed": lines["untimed"],
        "unloaded": [name for (name,) in lines["unloaded"]],
        "constant": [name for (name,) in lines["constant"]],
        "drive": {corner: (int(inputs), int(undriven), sample, slew)
                  for corner, inputs, undriven, sample, slew in lines["drive"]},
        "undriven": lines["undriven"],
        "load": lines["load"][0] if len(lines["load"]) == 1 else None,
        "unloaded_outputs": [name for (name,) in lines["unloaded_output"]],
        "macro_arcs": {corner: (int(macros), int(same), sample, delay)
                       for corner, macros, same, sample, delay in lines["macro_arc"]},
        "typical_macros": [name for (name,) in lines["typical_macro"]],
        "references": [name for (name,) in lines["reference"]],
        "reference_cells": lines["reference_cell"],
        "trees": {tree[0]: tree[1:] for tree in lines["tree"]},
    }
    missing = [key for key in ("std_cells", "macros", "nets_routed", "nets_unrouted",
                               "clock_gates", "port_inputs", "port_inputs_unloaded", "port_outputs",
                               "port_outputs_constant")
                if key not in counts]
    missing += [name for name in ("design", "die", "area", "load") if figures[name] is None]
    for corner in CORNERS:
        missing += [f"{check} slack at {corner}" for check in CHECKS
                    if (corner, check) not in figures["slack"]]
        missing += [f"{kind} {check} paths at {corner}" for kind in PATH_KINDS for check in CHECKS
                    if (kind, check, corner) not in paths]
        if corner not in figures["trees"]:
            missing.append(f"clock tree at {corner}")
        if corner not in figures["drive"]:
            missing.append(f"port drive at {corner}")
        if corner not in figures["macro_arcs"]:
            missing.append(f"macro arcs at {corner}")
    if missing:
        fail(f"missing from {path}: {', '.join(missing)}")
    return figures


def router_violations(log_path, drc_path):
    counts = DRT_LINE.findall(read(log_path))
    if not counts:
        fail(f"no violation count from the detailed router in {log_path}")
    violations = int(counts[-1])
    listed = sum(1 for line in read(drc_path).splitlines() if DRC_ENTRY.match(line))
    if listed != violations:
        fail(f"the router log gives {violations} violations and {drc_path} lists {listed}")
    return violations


def check(figures, violations):
    counts = figures["counts"]
    problems = []
    if counts["std_cells"] <= 0 or counts["nets_routed"] <= 0 or figures["area"] <= 0:
        problems.append("empty design")
    if len(figures["constant"]) != counts["port_outputs_constant"]:
        problems.append("the constant output bits listed disagree with their count")
    if counts["nets_unrouted"]:
        problems.append(f"{counts['nets_unrouted']} unrouted nets")
    if violations:
        problems.append(f"{violations} router DRC violations")
    for (corner, kind), (worst, total) in figures["slack"].items():
        if worst < 0 or total < 0:
            problems.append(f"negative {kind} slack at {corner} (worst {worst:.2f} ps, "
                            f"total {total:.2f} ps)")

    # Every clock gate enable and data port bit must be timed with slack
    free = FALSE_PATH_INPUTS.get(figures["design"], set())
    freed = [entry for entry in figures["untimed"] if entry[0] == "port_input" and entry[3] in free]
    figures["untimed"] = [entry for entry in figures["untimed"] if entry not in freed]
    for (kind, kind_check, corner), (timed, worst) in figures["paths"].items():
        expected = counts[PATH_KINDS[kind]]
        if kind == "port_input":
            expected -= sum(1 for entry in freed if entry[1:3] == (kind_check, corner))
        if timed != expected:
            problems.append(f"{expected - timed} of {expected} {kind} pins untimed for "
                            f"{kind_check} at {corner}")
        if expected and (worst == "none" or number(worst, f"{kind} slack") < 0):
            problems.append(f"{kind} {kind_check} at {corner} fails (worst {worst})")
    untimed = sorted({name for _, _, _, name in figures["untimed"]})
    if untimed:
        problems.append(f"untimed: {' '.join(untimed[:10])}" + (" ..." if len(untimed) > 10 else ""))

    # Every input but the clock must have a drive and every output a load
    for corner, (inputs, undriven, sample, slew) in figures["drive"].items():
        if inputs < counts["port_inputs"] + counts["port_inputs_unloaded"]:
            problems.append(f"{inputs} inputs checked for a drive at {corner}, fewer than the "
                            f"{counts['port_inputs'] + counts['port_inputs_unloaded']} data inputs")
        if undriven or number(slew, f"input slew at {corner}") <= 0:
            problems.append(f"{undriven} inputs without a drive at {corner}")
    outputs, unloaded, _, low, high = figures["load"]
    if int(outputs) != counts["port_outputs"] + counts["port_outputs_constant"]:
        problems.append(f"{outputs} outputs checked for a load, not the "
                        f"{counts['port_outputs'] + counts['port_outputs_constant']} outputs")
    if int(unloaded) or number(low, "output load") <= 0 or number(high, "output load") <= 0:
        problems.append(f"{unloaded} outputs without a load")

    # Every macro must be timed from the Liberty copy of each corner, so its
    # clock-to-data delay is longer at WC than at BC
    for corner, (macros, _, _, _) in figures["macro_arcs"].items():
        if macros != counts["macros"]:
            problems.append(f"{macros} of {counts['macros']} macros checked at {corner}")
    same = max(entry[1] for entry in figures["macro_arcs"].values())
    if same:
        problems.append(f"{same} macros with the same arcs at both corners: "
                        + " ".join(figures["typical_macros"][:4])
                        + (" ..." if same > 4 else ""))
    if counts["macros"]:
        slow, fast = (number(figures["macro_arcs"][corner][3], f"macro delay at {corner}")
                      for corner in CORNERS)
        if slow <= fast:
            problems.append(f"macro clock-to-data delay {slow} ns at WC is not above {fast} ns "
                            f"at BC")

    # The port delays must name one pin of the block's own tree
    if figures["references"] in ([], ["none"]):
        problems.append("no reference pin in the port delays")
    elif len(figures["references"]) > 1:
        problems.append(f"port delays on {len(figures['references'])} reference pins")
    if len(figures["references"]) == 1 and len(figures["reference_cells"]) != 1:
        problems.append("no cell found for the reference pin")
    for corner, tree in figures["trees"].items():
        low, high, skew = (number(value, f"{corner} clock tree") for value in tree[:3])
        if low > high or abs(high - low - skew) > 0.02:
            problems.append(f"clock tree figures at {corner} disagree")
        if "none" in tree[5:]:
            problems.append(f"no clock arrival at the reference pin at {corner}")
        else:
            for value in tree[5:]:
                number(value, f"reference arrival at {corner}")
    return problems


def write_reference(figures, path):
    """Write the reference pin and its clock arrival per corner for the assembled check."""
    references = figures["references"]
    if len(references) != 1 or references == ["none"] or len(figures["reference_cells"]) != 1:
        return None
    lines = [f"design {figures['design']}",
             f"reference_pin {references[0]}",
             "reference_cell {} {}".format(*figures["reference_cells"][0])]
    for corner in CORNERS:
        early, late = figures["trees"][corner][5:]
        if "none" in (early, late):
            return None
        lines.append(f"insertion {corner} {early} {late}")
    path.write_text("\n".join(lines + ["end"]) + "\n", encoding="utf-8")
    return path


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report_pnr.py <reports dir> <logs dir>")
    reports, logs = Path(sys.argv[1]), Path(sys.argv[2])
    figures = parse_signoff(reports / "6_yd_signoff.rpt")
    violations = router_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    counts = figures["counts"]

    # Cross-check the counts with the flow's own metrics
    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read(metrics_path))
    except json.JSONDecodeError as error:
        fail(f"{metrics_path} does not parse: {error}")
    for key, mine in (("finish__design__instance__count__macros", counts["macros"]),
                      ("finish__design__die__area", figures["area"])):
        if key not in metrics:
            fail(f"no {key} in {metrics_path}")
        if abs(float(metrics[key]) - mine) > 0.5:
            fail(f"{key} is {metrics[key]} in the flow's metrics and {mine} in the sign-off report")

    # Print the figures
    width, height = figures["die"]
    rows = [
        ("standard cells", f"{counts['std_cells']:,}"),
        ("macros", f"{counts['macros']}"),
        ("die", f"{width} x {height} um, {figures['area']:,.1f} um2"),
        ("nets routed, unrouted", f"{counts['nets_routed']:,}, {counts['nets_unrouted']}"),
        ("router DRC violations", f"{violations}"),
        ("clock gates", f"{counts['clock_gates']}"),
        ("data port bits", f"{counts['port_inputs'] + counts['port_outputs']:,} "
                           f"({counts['port_inputs']:,} in, {counts['port_outputs']:,} out)"),
        ("input bits without a load", " ".join([str(counts["port_inputs_unloaded"])]
                                               + figures["unloaded"][:8]
                                               + ["..."] * (len(figures["unloaded"]) > 8))),
        ("output bits tied to a constant", " ".join([str(counts["port_outputs_constant"])]
                                                    + figures["constant"][:8]
                                                    + ["..."] * (len(figures["constant"]) > 8))),
        ("output load", "{1} of {0} unloaded, {2} min {3} fF, max {4} fF".format(
            *figures["load"])),
        ("reference pin", " ".join(figures["references"])),
        ("reference cell", " ".join(" ".join(cell) for cell in figures["reference_cells"])
                           or "none"),
    ]
    for corner in CORNERS:
        for kind_check in CHECKS:
            worst, total = figures["slack"][(corner, kind_check)]
            rows.append((f"{kind_check} slack {corner}",
                         f"worst {worst:.2f} ps, total {total:.2f} ps"))
            for kind in PATH_KINDS:
                timed, kind_worst = figures["paths"][(kind, kind_check, corner)]
                worst_text = "" if kind_worst == "none" else f", worst {kind_worst} ps"
                rows.append((f"{kind.replace('_', ' ')} {kind_check} {corner}",
                             f"{timed} timed{worst_text}"))
        low, high, skew, low_sink, high_sink, early, late = figures["trees"][corner]
        rows.append((f"clock tree {corner}", f"min {low} ps ({low_sink}), max {high} ps "
                                             f"({high_sink}), skew {skew} ps"))
        rows.append((f"reference insertion {corner}", f"{early} ps early, {late} ps late"))
        inputs, undriven, sample, slew = figures["drive"][corner]
        rows.append((f"input drive {corner}", f"{undriven} of {inputs} undriven, {sample} "
                                              f"slew {slew} ps"))
        macros, same, sample, delay = figures["macro_arcs"][corner]
        rows.append((f"macro arcs {corner}", f"{same} of {macros} as at the other corner"
                                             + ("" if sample == "none"
                                                else f", {sample} clock to data {delay} ns")))
    for label, value in rows:
        print(f"report_pnr: {label:<26} {value}")

    # Hand the reference insertion delays to the assembled check. A stale file
    # from an earlier run is removed first, so that a failed report leaves none.
    reference_path = reports / "yd_reference.txt"
    reference_path.unlink(missing_ok=True)
    problems = check(figures, violations)
    if problems:
        fail("; ".join(problems))
    if write_reference(figures, reference_path) is None:
        fail("the reference pin or its clock arrival is missing")
    print(f"report_pnr: reference figures written to {reference_path}")
    print("report_pnr: PASS")


if __name__ == "__main__":
    main()
