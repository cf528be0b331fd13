#!/usr/bin/env python3
"""Merge the coverage data of the last make test and check it against its targets."""

import collections
import json
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
DATA = ROOT / "build" / "test" / "coverage"
WORK = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
SHIPPED_LIST = "rtl/yd_pf.f"
TARGET = float(os.environ.get("COVERAGE_TARGET", "90"))

# Cover points are read from the shipped RTL and from the bound checkers
COVER_SOURCES = ("rtl/", "dv/coverage/covers/")


def log(msg):
    print(msg, flush=True)


def fail(msg):
    log(f"FAIL coverage: {msg}")
    sys.exit(1)


def shipped_files():
    names = []
    for line in (ROOT / SHIPPED_LIST).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("+", "-", "//")):
            names.append(line)
    return names


def read_exclusions():
    """Read the exclusion list and check each entry against the source text."""
    entries = []
    problems = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 6 or not fields[5].strip():
            problems.append(f"exclusions.txt:{number}: needs six tab-separated fields with a reason")
            continue
        path, first, count, arm, text, reason = (f.strip() for f in fields)
        source = ROOT / path
        if not source.exists():
            problems.append(f"exclusions.txt:{number}: {path} does not exist")
            continue
        lines = source.read_text().splitlines()
        first, count = int(first), int(count)
        if first > len(lines) or lines[first - 1].strip() != text:
            problems.append(f"exclusions.txt:{number}: {path}:{first} no longer reads '{text}'")
            continue
        entries.append({"path": path, "lines": range(first, first + count), "arm": arm,
                        "reason": reason, "used": 0})
    return entries, problems


def excluded(entries, path, line, arm=None):
    for entry in entries:
        if entry["path"] != path or line not in entry["lines"]:
            continue
        if entry["arm"] == "-" or (arm is not None and entry["arm"] == arm
                                   and line == entry["lines"].start):
            entry["used"] += 1
            return True
    return False


def read_points(path):
    """Read every point of a coverage data file, with its hits summed over instances."""
    points = collections.OrderedDict()
    for row in path.read_text().splitlines():
        match = re.match(r"C '(.*)' (\d+)$", row)
        if not match:
            continue
        fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if item)
        key = (fields.get("t"), fields.get("f"), fields.get("l"), fields.get("n"), fields.get("o"),
               fields.get("page"), fields.get("h") if fields.get("t") == "covergroup" else None)
        hits, _ = points.get(key, (0, fields))
        points[key] = (hits + int(match.group(2)), fields)
    return points


def source_lines(fields):
    """List the source lines that a point counts, from its S ranges."""
    numbers = []
    for span in fields.get("S", fields.get("l", "")).split(","):
        if "-" in span:
            first, last = span.split("-")
            numbers += range(int(first), int(last) + 1)
        elif span:
            numbers.append(int(span))
    return numbers


def read_code(points):
    """Collect line hits per source line and branch hits per arm, by file."""
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(dict)
    for (kind, name, number, column, arm, _, _), (hits, fields) in points.items():
        if kind not in ("line", "branch"):
            continue
        for line in source_lines(fields):
            lines[name][line] += hits
        if kind == "branch":
            branches[name][(int(number), column, arm)] = hits
    return lines, branches


def read_covers(points):
    """Sum cover property and covergroup bin counts by name over every instance."""
    covers = collections.OrderedDict()
    for (kind, source, number, _, arm, page, bin_name), (hits, _) in points.items():
        if kind not in ("user", "covergroup") or not (source or "").startswith(COVER_SOURCES):
            continue
        name = f"{page.split('/', 1)[1]}.{arm}" if kind == "user" else bin_name
        total, _ = covers.get(name, (0, None))
        covers[name] = (total + hits, f"{source}:{number}")
    return covers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def has_logic(name):
    """Say whether a file holds procedural code, which must have coverage data.

    A top that holds only instances, wires and assertions gives Verilator no
    line or branch to count.
    """
    text = re.sub(r"//.*", "", (ROOT / name).read_text())
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.search(r"\b(always|always_ff|always_comb|always_latch|initial|function|task)\b",
                     text) is not None


def main():
    manifest_path = DATA / "manifest.json"
    if not manifest_path.exists():
        fail("no record of a make test run in build/test/coverage, so run make test first")
    manifest = json.loads(manifest_path.read_text())
    if manifest["builds_failed"]:
        fail(f"builds failed in the last make test: {', '.join(manifest['builds_failed'])}")
    # A failing test can stop before Verilator writes its counts. Leave such a
    # run out and say so, because make test has already reported it.
    runs = {label: run for label, run in manifest["runs"].items() if run["coverage"]}
    missing = [label for label, run in manifest["runs"].items()
               if not run["coverage"] and run.get("passed", True)]
    if missing:
        fail(f"runs that passed but wrote no coverage data: {', '.join(missing)}")
    for label, run in manifest["runs"].items():
        if not run["coverage"]:
            log(f"coverage: {label} failed in make test and wrote no coverage data, "
                "so its coverage is left out")
    if manifest["subset"]:
        log(f"coverage: the last make test ran a subset ({manifest['select']}), "
            "so the figures below are not the suite's")

    # Merge the data of every run
    WORK.mkdir(parents=True, exist_ok=True)
    inputs = [str(DATA / f"{label}.dat") for label in runs]
    merged = WORK / "merged.dat"
    info = WORK / "merged.info"
    log(f"coverage: merging {len(inputs)} runs")
    for cmd in (["verilator_coverage", "--write", str(merged), *inputs],
                ["verilator_coverage", "--write-info", str(info), str(merged)],
                ["verilator_coverage", "--annotate", str(WORK / "annotated"), str(merged)]):
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
        if proc.returncode != 0:
            fail(f"{cmd[0]} {cmd[1]} exited {proc.returncode}: {proc.stderr.strip()}")

    entries, problems = read_exclusions()
    for problem in problems:
        log(f"coverage: {problem}")
    points = read_points(merged)
    lines, branches = read_code(points)
    shipped = shipped_files()
    absent = [name for name in shipped if name not in lines and not name.startswith("rtl/pkg/")
              and has_logic(name)]
    uncovered = []

    # Count lines and branches of the shipped RTL, with and without exclusions
    log(f"{'file':34} {'lines':>15} {'branches':>15}")
    raw = collections.Counter()
    kept = collections.Counter()
    for name in shipped:
        file_counts = collections.Counter()
        for number, count in sorted(lines.get(name, {}).items()):
            raw["lines"] += 1
            raw["lines_hit"] += count > 0
            if excluded(entries, name, number):
                continue
            file_counts["lines"] += 1
            file_counts["lines_hit"] += count > 0
            if not count:
                uncovered.append(f"{name}:{number} line")
        for (number, _, arm), count in sorted(branches.get(name, {}).items(),
                                              key=lambda item: (item[0][0], int(item[0][1]))):
            raw["branches"] += 1
            raw["branches_hit"] += count > 0
            if excluded(entries, name, number, arm):
                continue
            file_counts["branches"] += 1
            file_counts["branches_hit"] += count > 0
            if not count:
                uncovered.append(f"{name}:{number} {arm}")
        kept.update(file_counts)
        if file_counts["lines"] or file_counts["branches"]:
            log(f"{name:34} {file_counts['lines_hit']:>5}/{file_counts['lines']:<5}"
                f"{percent(file_counts['lines_hit'], file_counts['lines']):4.0f}% "
                f"{file_counts['branches_hit']:>5}/{file_counts['branches']:<5}"
                f"{percent(file_counts['branches_hit'], file_counts['branches']):4.0f}%")

    (WORK / "uncovered.txt").write_text("".join(f"{u}\n" for u in uncovered))
    line_raw = percent(raw["lines_hit"], raw["lines"])
    branch_raw = percent(raw["branches_hit"], raw["branches"])
    line_kept = percent(kept["lines_hit"], kept["lines"])
    branch_kept = percent(kept["branches_hit"], kept["branches"])
    log(f"coverage without exclusions: lines {raw['lines_hit']}/{raw['lines']} ({line_raw:.1f}%), "
        f"branches {raw['branches_hit']}/{raw['branches']} ({branch_raw:.1f}%)")
    log(f"coverage with exclusions: lines {kept['lines_hit']}/{kept['lines']} ({line_kept:.1f}%), "
        f"branches {kept['branches_hit']}/{kept['branches']} ({branch_kept:.1f}%)")
    log(f"coverage: {len(uncovered)} uncovered lines and branches listed in "
        f"{(WORK / 'uncovered.txt').relative_to(ROOT)}, annotated sources in "
        f"{(WORK / 'annotated').relative_to(ROOT)}")
    unused = [e for e in entries if not e["used"]]
    for entry in unused:
        problems.append(f"exclusion {entry['path']}:{entry['lines'].start} matches no coverage point")
        log(f"coverage: {problems[-1]}")

    # Report every cover point by name
    covers = read_covers(points)
    missed = [name for name, (hits, _) in covers.items() if not hits]
    for name, (hits, where) in covers.items():
        log(f"{'HIT ' if hits else 'MISS'} {name} {hits} ({where})")
    log(f"cover points: {len(covers) - len(missed)} of {len(covers)} hit")

    verdicts = []
    if absent:
        verdicts.append(f"no coverage data for {', '.join(absent)}")
    if line_kept < TARGET:
        verdicts.append(f"line coverage {line_kept:.1f}% is below {TARGET:.0f}%")
    if branch_kept < TARGET:
        verdicts.append(f"branch coverage {branch_kept:.1f}% is below {TARGET:.0f}%")
    if missed:
        verdicts.append(f"{len(missed)} cover points never hit: {', '.join(missed)}")
    if not covers:
        verdicts.append("no cover points found in the coverage data")
    if problems:
        verdicts.append(f"{len(problems)} problems with the exclusion list")
    if manifest["subset"]:
        verdicts.append("the last make test ran a subset of the suite")
    for verdict in verdicts:
        log(f"FAIL coverage: {verdict}")
    if verdicts:
        return 1
    log("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
