#!/usr/bin/env python3
"""Build and run every unit and top-level testbench, then summarize."""

import concurrent.futures
import json
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "test"
COVERAGE_DATA = BUILD / "coverage"
COVERS = ROOT / "dv" / "coverage" / "covers"
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))
SIM_TIMEOUT = int(os.environ.get("SIM_TIMEOUT", "1200"))
# TESTS narrows a run to the unit testbenches and top-level runs it matches
SELECT = re.compile(os.environ.get("TESTS", ".*"))

# Every build carries line, branch and cover-point counters, so that one run
# serves both make test and make coverage
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Werror-IMPLICIT",
    "--x-assign", "unique", "--x-initial", "unique",
    "--coverage-line", "--coverage-user",
    "-Irtl/pkg", "rtl/lint.vlt",
]

# The unit testbenches run for seconds, so their C++ is built without
# optimization, which halves the build time. Several unit builds run side by
# side, one compiler each.
UNIT_CFLAGS = ["-CFLAGS", "-O0", "--build-jobs", "1"]

# The top-level tests run long enough to need -O1 on the code that runs every
# cycle. Its construction code is built without optimization, because its
# coverage set-up is one function of some 15,000 lines that took 300 s to
# compile at -O1. Verilator joins its output into as many files as there are
# build jobs unless told otherwise, which left two files of about 30 MB to
# compile, so the output is split into 16 groups of small functions that JOBS
# compilers share.
TOP_CFLAGS = [
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
    "--output-split", "5000", "--output-split-cfuncs", "1000", "--output-groups", "16",
    "--build-jobs", str(JOBS), "--verilate-jobs", str(JOBS),
]

RESULT = re.compile(r"^(PASS|FAIL) ([^\s:]+):?(.*)$")


def log(msg):
    print(msg, flush=True)


def known_failures():
    listing = ROOT / "dv" / "known_failures.txt"
    names = {}
    if listing.exists():
        for line in listing.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                names[name] = reason.strip()
    return names


def execute(cmd, log_path, timeout=None):
    """Run a command into a log file and return its exit code, wall and processor seconds."""
    start = time.time()
    with open(log_path, "w") as handle:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    expired = threading.Event()

    def stop():
        expired.set()
        proc.kill()

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    # Reap the child here to read its own processor time and that of the
    # compilers and make it waited for
    _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    code = -1 if expired.is_set() else proc.returncode
    return code, time.time() - start, usage.ru_utime + usage.ru_stime, expired.is_set()


def sources(filelist):
    """List the source files that a file list names, following -f."""
    names = []
    for line in (ROOT / filelist).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            names += sources(line[3:].strip())
        elif line and not line.startswith(("+", "-", "//", "#")):
            names.append(line)
    return names


def cover_files(filelist):
    """Pick the bound cover checkers of the design files in a build."""
    picked = []
    for name in sources(filelist):
        checker = COVERS / (pathlib.Path(name).stem + "_cover.sv")
        if name.startswith("rtl/") and checker.exists():
            picked.append(str(checker.relative_to(ROOT)))
    return picked


def build(name, filelist, top):
    mdir = BUILD / name
    cflags = TOP_CFLAGS if name == "top" else UNIT_CFLAGS
    cmd = ["verilator", *VERILATOR_FLAGS, *cflags, "-f", str(filelist),
           *cover_files(filelist), "--top-module", top, "-Mdir", str(mdir)]
    code, wall, cpu, _ = execute(cmd, BUILD / f"{name}.build.log")
    log(f"built {name} in {wall:.0f} s ({cpu:.0f} s of processor time), exit {code}")
    return code == 0, mdir / f"V{top}", {"wall": wall, "cpu": cpu}


def run(label, binary, args):
    data = COVERAGE_DATA / f"{label}.dat"
    data.unlink(missing_ok=True)
    cmd = [str(binary), "+verilator+rand+reset+2",
           f"+verilator+coverage+file+{data}", *args]
    code, wall, cpu, expired = execute(cmd, BUILD / f"{label}.log", SIM_TIMEOUT)
    out = (BUILD / f"{label}.log").read_text(errors="replace")
    if expired:
        out += f"\nwall-clock time-out after {SIM_TIMEOUT} s"
        (BUILD / f"{label}.log").write_text(out)
    results = [m.groups()[:2] + (m.group(3).strip(),)
               for m in map(RESULT.match, out.splitlines()) if m]
    if not results:
        results = [("FAIL", label, f"no result line, exit {code}")]
    elif code != 0 and all(r[0] == "PASS" for r in results):
        results.append(("FAIL", label, f"exit {code} after passing lines"))
    log(f"ran {label} in {wall:.0f} s ({cpu:.0f} s of processor time)")
    passed = all(r[0] == "PASS" for r in results)
    return results, {"wall": wall, "cpu": cpu, "passed": passed, "coverage": data.exists()}


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
    manifest_path = COVERAGE_DATA / "manifest.json"
    manifest_path.unlink(missing_ok=True)
    known = known_failures()
    jobs = []
    for filelist in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        unit = filelist.parent.name
        if SELECT.search(f"unit_{unit}"):
            jobs.append((f"unit_{unit}", filelist.relative_to(ROOT), f"tb_{unit}",
                         [[unit, ["+SEED=1"]]]))
    top_lists = sorted((ROOT / "dv" / "top").glob("tests*.txt"))
    if os.environ.get("UNIT_ONLY"):
        log("running the unit testbenches only (UNIT_ONLY is set)")
    elif top_lists:
        runs = []
        lines = [line for top_list in top_lists for line in top_list.read_text().splitlines()]
        for line in lines:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                runs.append([fields[0] + "".join("_" + a.split("=")[-1] for a in fields[1:]
                                                 if a.startswith("+SEED")),
                             [f"+TEST={fields[0]}", *fields[1:]]])
        # Start the longest build first
        runs = [r for r in runs if SELECT.search(r[0])]
        if runs:
            jobs.insert(0, ("top", pathlib.Path("dv/top/files.f"), "tb_top", runs))

    subset = SELECT.pattern != ".*" or bool(os.environ.get("UNIT_ONLY"))
    if SELECT.pattern != ".*":
        log(f"running the tests that match {SELECT.pattern} (TESTS is set)")
    results = []
    failed_builds = []
    timing = {"builds": {}, "runs": {}}
    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        built = {pool.submit(build, j[0], j[1], j[2]): j for j in jobs}
        pending = {}
        # Queue the runs of each build as soon as it is done, so that the unit
        # tests run while the top-level build compiles
        for fut in concurrent.futures.as_completed(built):
            name, _, _, runs = built[fut]
            ok, binary, spent = fut.result()
            timing["builds"][name] = spent
            if not ok:
                failed_builds.append(name)
                continue
            for label, args in runs:
                pending[label] = pool.submit(run, label, binary, args)
        for name, _, _, runs in jobs:
            if name in failed_builds:
                results.append(("FAIL", name, "build failed, see its build log"))
                continue
            for label, _ in runs:
                found, spent = pending[label].result()
                results.extend(found)
                timing["runs"][label] = spent

    # Record what ran, for make coverage and for the time estimate
    manifest_path.write_text(json.dumps({
        "subset": subset, "select": SELECT.pattern, "jobs": JOBS,
        "builds_failed": failed_builds,
        **timing}, indent=1))

    passed = failed = expected = 0
    for status, name, detail in results:
        if status == "PASS":
            passed += 1
            note = "  (listed as a known issue; it now passes)" if name in known else ""
            log(f"PASS {name}{note}")
        elif name in known:
            expected += 1
            log(f"KNOWN {name}: {detail} [known issue: {known[name]}]")
        else:
            failed += 1
            log(f"FAIL {name}: {detail}")

    build_cpu = sum(t["cpu"] for t in timing["builds"].values())
    run_cpu = sum(t["cpu"] for t in timing["runs"].values())
    log(f"processor time: builds {build_cpu:.0f} s, runs {run_cpu:.0f} s")
    log(f"known issues failing as listed: {expected}")
    log(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
