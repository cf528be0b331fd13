#!/usr/bin/env python3
"""Cells of every unit build in the hierarchical netlist of yd_pf."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILDS_FILE = ROOT / "syn" / "unit_builds.txt"
STD_SUFFIX = "_ASAP7_75t_R"
MACRO_PREFIX = "fakeregfile_"

MODULE_LINE = re.compile(r"^module\s+(\S+)\s*\(")
INSTANCE_LINE = re.compile(r"^\s+(\S+)\s+(\S+)\s+\($")
PIN_LINE = re.compile(r"^\s+\.\S+\(.*\),?$")
DECLARATION = re.compile(r"^\s+(input|output|inout|wire|assign)\s")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)$")
COMMENT = re.compile(r"^/\*.*\*/$")


def fail(message):
    sys.exit(f"unit_builds: FAIL {message}")


def read_builds(path):
    builds = []
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 2:
            fail(f"{path} line {number} is not a module and an instance: {line}")
        builds.append(tuple(fields))
    if not builds:
        fail(f"no unit builds in {path}")
    return builds


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def parse_netlist(path):
    """Return every module with its instances as (cell type, instance name)."""
    modules = {}
    current = None
    in_header = False
    in_instance = False
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        if in_header:
            in_header = not line.rstrip().endswith(";")
            continue
        if not line.strip() or ATTRIBUTE.match(line) or COMMENT.match(line):
            continue
        if current is None:
            match = MODULE_LINE.match(line)
            if not match:
                fail(f"unparsed line {number} of {path}: {line.strip()}")
            current = modules.setdefault(unescape(match.group(1)), [])
            in_header = not line.rstrip().endswith(";")
            continue
        if in_instance:
            if line.strip() == ");":
                in_instance = False
            elif not PIN_LINE.match(line):
                fail(f"unparsed line {number} of {path}: {line.strip()}")
            continue
        if line.strip() == "endmodule":
            current = None
            continue
        if DECLARATION.match(line):
            if not line.rstrip().endswith(";"):
                fail(f"declaration over several lines at line {number} of {path}")
            continue
        match = INSTANCE_LINE.match(line)
        if not match:
            fail(f"unparsed line {number} of {path}: {line.strip()}")
        current.append((unescape(match.group(1)), unescape(match.group(2))))
        in_instance = True
    if current is not None or in_instance:
        fail(f"{path} ends inside a module")
    return modules


def build_of_module(module, builds):
    """Name the unit build whose module this is, or None."""
    for unit, _ in builds:
        if module == unit or module.startswith(unit + "$"):
            return unit
    return None


def write_top(netlist, top, builds, instances, out):
    """Write the top module alone, its unit instances renamed to the unit modules.

    Instances of units that are not in the list are left out, and so are the
    attribute lines."""
    units = dict((instance, unit) for unit, instance in builds)
    lines = netlist.read_text(encoding="utf-8").splitlines()
    text = []
    inside = False
    dropping = False
    for line in lines:
        match = MODULE_LINE.match(line)
        if match and unescape(match.group(1)) == top:
            inside = True
        if not inside:
            continue
        if dropping:
            dropping = line.strip() != ");"
            continue
        if ATTRIBUTE.match(line):
            continue
        match = INSTANCE_LINE.match(line)
        if match:
            name = unescape(match.group(2))
            unit = build_of_module(unescape(match.group(1)), builds)
            if unit is not None and units.get(name) == unit:
                if name not in instances:
                    dropping = True
                    continue
                line = f"  {unit} {name} ("
        text.append(line)
        if line.strip() == "endmodule":
            break
    out.write_text("\n".join(text) + "\n", encoding="utf-8")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", default="yd_pf")
    parser.add_argument("--builds", type=Path, default=BUILDS_FILE)
    parser.add_argument("--write-top", type=Path,
                        help="write the top module alone, with its unit instances only")
    parser.add_argument("--instances", nargs="*",
                        help="unit instances to keep in --write-top (every build by default)")
    parser.add_argument("--no-fail", action="store_true",
                        help="report coverage problems without failing")
    args = parser.parse_args()

    if not args.netlist.is_file():
        fail(f"missing netlist {args.netlist}")
    builds = read_builds(args.builds)
    modules = parse_netlist(args.netlist)
    if args.top not in modules:
        fail(f"no module {args.top} in {args.netlist}")

    # Find each unit build among the instances of the top
    top_instances = {name: kind for kind, name in modules[args.top]}
    problems = []
    for unit, instance in builds:
        kind = top_instances.get(instance)
        if kind is None:
            problems.append(f"{unit} has no instance {instance} in {args.top}")
        elif build_of_module(kind, builds) != unit:
            problems.append(f"{args.top}.{instance} is {kind}, not the {unit} module")

    # Walk every leaf cell and collect the builds above it
    counts = {unit: [0, 0] for unit, _ in builds}
    outside = []
    doubled = []
    unknown = set()

    def walk(module, path, owners, depth):
        if depth > 64:
            fail(f"hierarchy deeper than 64 levels at {path}")
        for kind, name in modules[module]:
            full = f"{path}.{name}" if path else name
            if kind in modules:
                unit = build_of_module(kind, builds)
                walk(kind, full, owners + [unit] if unit else owners, depth + 1)
                continue
            if kind.endswith(STD_SUFFIX):
                column = 0
            elif kind.startswith(MACRO_PREFIX):
                column = 1
            else:
                unknown.add(kind)
                continue
            if not owners:
                outside.append((full, kind, path or args.top))
            elif len(owners) > 1:
                doubled.append((full, owners))
            else:
                counts[owners[0]][column] += 1

    walk(args.top, "", [], 0)
    if unknown:
        fail(f"cells of unknown kind: {' '.join(sorted(unknown))}")

    # Print the table of builds
    print(f"unit_builds: {'build':<20} {'instance':<20} {'std cells':>10} {'macros':>7}")
    for unit, instance in builds:
        std, macro = counts[unit]
        print(f"unit_builds: {unit:<20} {instance:<20} {std:>10,} {macro:>7}")
        if std + macro == 0 and instance in top_instances:
            problems.append(f"{unit} holds no cell")
    total_std = sum(std for std, _ in counts.values())
    total_macro = sum(macro for _, macro in counts.values())
    print(f"unit_builds: {'in the builds':<41} {total_std:>10,} {total_macro:>7}")

    # Report cells in no build or in two
    outside_std = sum(1 for _, kind, _ in outside if kind.endswith(STD_SUFFIX))
    print(f"unit_builds: {'in no build':<41} {outside_std:>10,} {len(outside) - outside_std:>7}")
    print(f"unit_builds: {'in two or more builds':<41} {len(doubled):>10,}")
    if outside:
        parents = {}
        for _, _, parent in outside:
            parents[parent] = parents.get(parent, 0) + 1
        for parent, count in sorted(parents.items(), key=lambda item: -item[1]):
            print(f"unit_builds: {count:,} cells directly in {parent}")
        for full, kind, _ in outside[:10]:
            print(f"unit_builds: in no build: {full} ({kind})")
        problems.append(f"{len(outside):,} cells in no build")
    if doubled:
        for full, owners in doubled[:10]:
            print(f"unit_builds: in {len(owners)} builds: {full} ({' '.join(owners)})")
        problems.append(f"{len(doubled):,} cells in two or more builds")
    if args.write_top:
        keep = args.instances if args.instances is not None else [i for _, i in builds]
        write_top(args.netlist, args.top, builds, set(keep), args.write_top)
        print(f"unit_builds: top module written to {args.write_top} with {len(keep)} units")
    if problems and args.no_fail:
        print(f"unit_builds: FAIL (not stopping) {'; '.join(problems)}")
        return
    if problems:
        fail("; ".join(problems))
    print("unit_builds: PASS")


if __name__ == "__main__":
    main()
