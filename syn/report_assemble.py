#!/usr/bin/env python3
"""Print the figures of the assembled timing check and fail on a miss."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
# A reference pin must move by exactly its latency, to the rounding of the
# report, and then sit on the target to within ALIGN_TOLERANCE
SHIFT_TOLERANCE = 0.05
ALIGN_TOLERANCE = 0.5

LINES = {
    "units": r"units (\d+)",
    "uncertainty": r"uncertainty (\S+)",
    "wire_setup": r"wire_setup (\S+)",
    "target": r"target (WC|BC) (\S+) (\S+)",
    "clock_arcs": r"clock_arcs (\d+)",
    "parasitics": r"parasitics (unannotated|partial) (\d+)",
    "reference": r"reference (\S+) (WC|BC) unit (\S+) (\S+) latency (\S+) (\S+) "
                 r"before (\S+) (\S+) after (\S+) (\S+)",
    "crossing": r"crossing (\S+) (\S+) (\d+)",
    "crossing_arcs": r"crossing_arcs (\d+)",
    "constant_pins": r"constant_pins (\d+)",
    "paths": r"paths (WC|BC) (setup|hold) endpoints (\d+) failing (\d+) worst (\S+)"
             r"(?: from (\S+) to (\S+))?",
    "untimed_pin": r"untimed_pin (\S+) (\S+)",
    "untimed_pins": r"untimed_pins (\d+)",
    "end": r"end",
}


def fail(message):
    sys.exit(f"report_assemble: FAIL {message}")


def number(text, what):
    try:
        return float(text)
    except ValueError:
        fail(f"{what} is not a number: {text!r}")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: report_assemble.py <report> <manifest> <partial 0|1>")
    path, manifest, partial = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3] == "1"
    if not path.is_file():
        fail(f"missing report {path}")
    lines = {kind: [] for kind in LINES}
    for line in path.read_text(encoding="utf-8").splitlines():
        line = line.strip()
        for kind, pattern in LINES.items():
            match = re.fullmatch(pattern, line)
            if match:
                lines[kind].append(match.groups())
                break
        else:
            if line:
                fail(f"unparsed line in {path}: {line}")
    if not lines["end"]:
        fail(f"{path} is cut short (no end line)")
    for kind in ("units", "uncertainty", "wire_setup", "clock_arcs", "crossing_arcs",
                 "constant_pins", "untimed_pins"):
        if len(lines[kind]) != 1:
            fail(f"{path} has {len(lines[kind])} {kind} lines")

    problems = []
    units = int(lines["units"][0][0])
    instances = [line.split()[1] for line in manifest.read_text(encoding="utf-8").splitlines()
                 if line.strip()]
    if units != len(instances):
        problems.append(f"{units} units timed, {len(instances)} in the manifest")
    print(f"report_assemble: {'units':<28} {units} ({' '.join(instances)})")
    print(f"report_assemble: {'clock uncertainty S':<28} {lines['uncertainty'][0][0]} ps, "
          f"setup and hold")
    print(f"report_assemble: {'setup wire allowance W':<28} {lines['wire_setup'][0][0]} ps "
          f"on each net arc between units")

    parasitics = dict(lines["parasitics"])
    if set(parasitics) != {"unannotated", "partial"}:
        problems.append("no parasitic annotation counts")
    else:
        print(f"report_assemble: {'drivers without SPEF':<28} {parasitics['unannotated']} "
              f"unannotated, {parasitics['partial']} annotated inside the units only")

    # Reference pins and the latency that lines them up
    targets = {corner: (number(early, "target"), number(late, "target"))
               for corner, early, late in lines["target"]}
    for corner in CORNERS:
        if corner not in targets:
            problems.append(f"no target insertion delay at {corner}")
            continue
        print(f"report_assemble: {'target insertion ' + corner:<28} "
              f"{targets[corner][0]:.2f} ps early, {targets[corner][1]:.2f} ps late")
    seen = set()
    lost = {corner: [] for corner in CORNERS}
    for (instance, corner, unit_early, unit_late, add_early, add_late,
         before_early, before_late, after_early, after_late) in lines["reference"]:
        seen.add((instance, corner))
        values = [number(text, f"reference figure of {instance}") for text in
                  (unit_early, unit_late, add_early, add_late, before_early, before_late,
                   after_early, after_late)]
        unit_e, unit_l, add_e, add_l, before_e, before_l, after_e, after_l = values
        # The clk_i wire that no SPEF covers, as the unit report less the arrival here
        lost_e, lost_l = unit_e - before_e, unit_l - before_l
        lost[corner].append((max(lost_e, lost_l, key=abs), instance))
        print(f"report_assemble: reference {instance:<18} {corner} unit {unit_e:.2f}/{unit_l:.2f}, "
              f"here {before_e:.2f}/{before_l:.2f} (lost wire {lost_e:.2f}/{lost_l:.2f}), "
              f"latency {add_e:+.2f}/{add_l:+.2f}, after {after_e:.2f}/{after_l:.2f} ps")
        if abs(after_e - before_e - add_e) > SHIFT_TOLERANCE or \
                abs(after_l - before_l - add_l) > SHIFT_TOLERANCE:
            problems.append(f"the latency of {instance} did not move its reference pin at {corner}")
        if min(add_e, add_l) < -SHIFT_TOLERANCE:
            problems.append(f"the latency of {instance} at {corner} is below zero "
                            f"({add_e:.2f}/{add_l:.2f} ps), so the target is earlier than its "
                            f"arrival here")
        if corner in targets and (abs(after_e - targets[corner][0]) > ALIGN_TOLERANCE or
                                  abs(after_l - targets[corner][1]) > ALIGN_TOLERANCE):
            problems.append(f"reference of {instance} at {corner} arrives at "
                            f"{after_e:.2f}/{after_l:.2f} ps, off the target "
                            f"{targets[corner][0]:.2f}/{targets[corner][1]:.2f} ps")
    for corner in CORNERS:
        if lost[corner]:
            figure, instance = max(lost[corner], key=lambda item: abs(item[0]))
            print(f"report_assemble: {'lost clk_i wire ' + corner:<28} up to {figure:.2f} ps "
                  f"({instance}), taken up by its latency")
    for instance in instances:
        for corner in CORNERS:
            if (instance, corner) not in seen:
                problems.append(f"no reference figures for {instance} at {corner}")
    clock_arcs = int(lines["clock_arcs"][0][0])
    print(f"report_assemble: {'clock arcs with latency':<28} {clock_arcs}")
    if clock_arcs < units:
        problems.append(f"latency on {clock_arcs} clock arcs for {units} units")

    # Nets between units
    arcs = int(lines["crossing_arcs"][0][0])
    for source, sink, count in lines["crossing"]:
        print(f"report_assemble: {'net arcs ' + source + ' to ' + sink:<28} {count}")
    print(f"report_assemble: {'net arcs between units':<28} {arcs}, "
          f"{lines['constant_pins'][0][0]} more from tie cells")
    if arcs == 0:
        problems.append("no net between units")

    # Paths between units
    paths = {(corner, check): rest for corner, check, *rest in lines["paths"]}
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in paths:
                problems.append(f"no {check} figures at {corner}")
                continue
            endpoints, failing, worst, start, stop = paths[(corner, check)]
            if worst == "none":
                print(f"report_assemble: {check + ' ' + corner:<28} no path")
                problems.append(f"no {check} path between units at {corner}")
                continue
            slack = number(worst, f"{check} slack at {corner}")
            print(f"report_assemble: {check + ' ' + corner:<28} {int(endpoints):,} endpoints, "
                  f"{failing} failing, worst {slack:.2f} ps from {start} to {stop}")
            if slack < 0 or int(failing):
                problems.append(f"negative {check} slack at {corner} ({slack:.2f} ps, "
                                f"{failing} endpoints)")
    untimed = int(lines["untimed_pins"][0][0])
    print(f"report_assemble: {'untimed load pins':<28} {untimed}"
          + "".join(f"\nreport_assemble:   {pin} ({kind})" for pin, kind in lines["untimed_pin"]))
    # A partial run leaves the nets to and from the missing units without a
    # driver or a load, so it lists its untimed pins without failing on them
    if untimed and partial:
        print("report_assemble: untimed load pins are expected in a partial run and are not "
              "counted as a failure")
    elif untimed:
        problems.append(f"{untimed} load pins between units without a timed path")

    if problems:
        fail("; ".join(problems))
    if partial:
        print("report_assemble: PASS on the units above only, which is not a sign-off")
    else:
        print("report_assemble: PASS")


if __name__ == "__main__":
    main()
