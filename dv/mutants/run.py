#!/usr/bin/env python3
"""Apply each mutant of table.tsv to a copy of the RTL and run its test.

A mutant is killed when its test reports FAIL or its cycle watchdog fires.
A build failure is reported as such and is never counted as a kill.
"""

import concurrent.futures
import csv
import json
import os
import pathlib
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
sys.dont_write_bytecode = True
import run_tests  # noqa: E402
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
WORK = ROOT / "build" / "mutants"
MANIFEST = ROOT / "build" / "test" / "coverage" / "manifest.json"
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))


def log(msg):
    print(msg, flush=True)


def run_one(row):
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    (copy / "dv").symlink_to(ROOT / "dv")
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return row["id"], "line gone", 0.0
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    unit = row["test"].removeprefix("unit_")
    filelist = f"dv/unit/{unit}/files.f"

    # Build the mutant exactly as make test builds its unit test, so that the
    # object cache serves every class but those the mutation changes
    code, _, build_cpu = run_tests.build_model("unit", pathlib.Path(filelist), f"tb_{unit}",
                                               pathlib.Path("obj"), copy / "build.log", cwd=copy)
    if code != 0:
        return row["id"], "does not build", build_cpu

    # Stop the simulation at its first FAIL line, which already kills the
    # mutant, and after 600 s, which does not. The simulation's output is line
    # buffered so that the line is seen when it is printed.
    sim = subprocess.Popen(["stdbuf", "-oL", str(copy / "obj" / f"Vtb_{unit}"),
                            "+verilator+rand+reset+2",
                            f"+verilator+coverage+file+{copy / 'coverage.dat'}", "+SEED=1"],
                           cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                           errors="replace")
    expired = threading.Event()

    # Signal the simulation by its id, because Popen.kill() may reap it and
    # the reaping below must read its processor time
    def halt():
        try:
            os.kill(sim.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    def stop():
        expired.set()
        halt()

    timer = threading.Timer(600, stop)
    timer.start()
    lines = []
    failed = False
    for line in sim.stdout:
        lines.append(line)
        if line.startswith("FAIL "):
            failed = True
            halt()
            break
    sim.stdout.close()
    timer.cancel()
    # Reap the simulation here to read its own processor time
    _, status, usage = os.wait4(sim.pid, 0)
    sim.returncode = os.waitstatus_to_exitcode(status)
    cpu = build_cpu + usage.ru_utime + usage.ru_stime
    out = "".join(lines)
    (copy / "sim.log").write_text(out)
    if expired.is_set() and not failed:
        return row["id"], "wall-clock time-out (not a kill)", cpu
    asserted = sim.returncode != 0 and "%Error" in out
    return row["id"], "killed" if failed or asserted else "survived", cpu


def main():
    with TABLE.open() as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                  delimiter="\t"))
    waived = {}
    if WAIVED.exists():
        for line in WAIVED.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                waived[key] = reason.strip()
    equivalent = {}
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, module, _ = line.split(" ", 2)
                equivalent[key] = module
    # Arguments pick rows by id (m12) or by test (sandbox_queue)
    only = set(sys.argv[1:])
    rows = [r for r in rows if not only or r["test"] in only or r["id"] in only]
    WORK.mkdir(parents=True, exist_ok=True)
    log(f"mutants: running {len(rows)} rows")
    start = time.time()

    # Start the first row of each test, longest make test build first, and
    # the test's other rows once it is done. The first build fills the object
    # cache with the files that the other rows of the test share.
    by_test = {}
    for row in rows:
        by_test.setdefault(row["test"], []).append(row)
    builds = {}
    if MANIFEST.exists():
        builds = json.loads(MANIFEST.read_text()).get("builds", {})
    order = sorted(by_test, key=lambda test: -builds.get(f"unit_{test}", {}).get("cpu", 0))
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        running = {pool.submit(run_one, by_test[test][0]): test for test in order}
        while running:
            finished, _ = concurrent.futures.wait(running,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                test = running.pop(future)
                key, outcome, cpu = future.result()
                outcomes[key] = outcome
                log(f"mutants: {key} {outcome} ({len(outcomes)} of {len(rows)}, "
                    f"{cpu:.0f} s of processor time)")
                if test is not None:
                    for row in by_test[test][1:]:
                        running[pool.submit(run_one, row)] = None
    for key, outcome in outcomes.items():
        if outcome == "survived" and key in equivalent:
            proof = subprocess.run(["bash", str(ROOT / "dv" / "mutants" / "prove_equiv.sh"), key,
                                    equivalent[key]], capture_output=True, text=True)
            outcomes[key] = ("survived, proved equivalent" if proof.returncode == 0
                             else "survived, equivalence proof failed")
    bad = 0
    for row in rows:
        outcome = outcomes[row["id"]]
        note = ""
        if outcome not in ("killed", "survived, proved equivalent"):
            if row["id"] in waived and outcome == "survived":
                note = f" (waived: {waived[row['id']]})"
            else:
                bad += 1
        log(f"{row['id']} {row['file']}:{row['line']} {outcome}{note}")
    killed = sum(1 for o in outcomes.values() if o == "killed")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    log(f"mutants: {len(rows)} rows in {time.time() - start:.0f} s "
        f"({usage.ru_utime + usage.ru_stime:.0f} s of processor time)")
    log(f"mutants: {killed} killed, {bad} not killed and not waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
