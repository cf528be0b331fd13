#!/usr/bin/env python3
"""Build the RISC-V trace kernels, run them under QEMU and write L2 observation traces."""

import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile
import threading

ROOT = pathlib.Path(__file__).resolve().parents[2]
KERNELS = ROOT / "dv" / "tests" / "cases" / "kernels"
TRACES = ROOT / "dv" / "tests" / "cases" / "traces"
BUILD = ROOT / "build" / "traces"
NAMES = ["copy", "column", "gather", "list", "mixed"]

CC = "riscv64-unknown-elf-gcc"
OBJDUMP = "riscv64-unknown-elf-objdump"
QEMU = "qemu-riscv64"
CFLAGS = ["-march=rv64im", "-mabi=lp64", "-O2", "-nostdlib", "-static", "-ffreestanding",
          "-fno-builtin", "-fno-tree-loop-distribute-patterns",
          "-Wl,-Ttext=0x10000", "-Wl,--section-start=.huge=0x40000000"]

# L1D in front of the L2: 32 KB, 8 ways, 64-byte lines, LRU, write-allocate
L1_SETS = 64
L1_WAYS = 8

# Fixed page map: 4 KB pages scatter over physical pages from 4 GB up, the huge
# section maps onto 2 MB frames from 512 GB up
HUGE_BASE = 0x4000_0000
HUGE_SIZE = 0x100_0000
SMALL_PPN_BASE = 0x10_0000
HUGE_FRAME_BASE = 0x4_0000

# Core instructions per L2 clock, for the idle cycles between records
INSNS_PER_CYCLE = 8
IDLE_MAX = 63
ASID = 1

TRACE_LINE = re.compile(r"^Trace \d+: 0x[0-9a-f]+ \[[0-9a-f]+/([0-9a-f]+)/")
REG_PAIR = re.compile(r"x(\d+)/\S+\s+([0-9a-f]{16})")


def log(msg):
    print(f"traces: {msg}", flush=True)


def run(cmd, **kwargs):
    proc = subprocess.run(cmd, capture_output=True, text=True, **kwargs)
    if proc.returncode != 0:
        sys.exit(f"traces: {' '.join(map(str, cmd))} failed:\n{proc.stdout}{proc.stderr}")
    return proc.stdout


def instruction_words(elf):
    """Map each text address to its 32-bit instruction word."""
    words = {}
    for line in run([OBJDUMP, "-d", str(elf)]).splitlines():
        match = re.match(r"^\s+([0-9a-f]+):\s+([0-9a-f]{8})\s", line)
        if match:
            words[int(match.group(1), 16)] = int(match.group(2), 16)
    if not words:
        sys.exit(f"traces: no instructions found in {elf}")
    return words


def memory_access(word):
    """Return (is_store, rs1, offset) for a load or store, or None."""
    opcode = word & 0x7f
    rs1 = (word >> 15) & 0x1f
    if opcode == 0x03:
        offset = word >> 20
    elif opcode == 0x23:
        offset = ((word >> 25) << 5) | ((word >> 7) & 0x1f)
    elif opcode in (0x07, 0x27, 0x2f):
        sys.exit(f"traces: unexpected floating-point or atomic access {word:08x}")
    else:
        return None
    if offset & 0x800:
        offset -= 0x1000
    return opcode == 0x23, rs1, offset


def translate(address):
    """Return (physical address, huge page) under the fixed page map."""
    if HUGE_BASE <= address < HUGE_BASE + HUGE_SIZE:
        frame = (address - HUGE_BASE) >> 21
        physical_frame = HUGE_FRAME_BASE + ((frame * 40503) & 0x3ff)
        return (physical_frame << 21) | (address & 0x1f_ffff), True
    page = address >> 12
    physical_page = SMALL_PPN_BASE + ((page * 2654435761) & 0xff_ffff)
    return (physical_page << 12) | (address & 0xfff), False


class L1Filter:
    """LRU set-associative cache that passes on its misses."""

    def __init__(self):
        self.sets = [[] for _ in range(L1_SETS)]

    def access(self, line):
        ways = self.sets[line % L1_SETS]
        if line in ways:
            ways.remove(line)
            ways.append(line)
            return False
        if len(ways) == L1_WAYS:
            ways.pop(0)
        ways.append(line)
        return True


def trace_kernel(name, workdir):
    elf = workdir / f"{name}.elf"
    run([CC, *CFLAGS, "-I", str(KERNELS), str(KERNELS / "crt0.S"), str(KERNELS / f"{name}.c"),
         "-o", str(elf)])
    words = instruction_words(elf)

    # Stream QEMU's log through a pipe, one instruction per translation block
    fifo = workdir / f"{name}.fifo"
    os.mkfifo(fifo)
    qemu = subprocess.Popen([QEMU, "-one-insn-per-tb", "-d", "exec,cpu,nochain", "-D", str(fifo),
                             str(elf)], stdout=subprocess.PIPE, stderr=subprocess.PIPE)
    errors = []
    threading.Thread(target=lambda: errors.append(qemu.communicate()), daemon=True).start()

    l1 = L1Filter()
    records = []
    instructions = 0
    since_record = 0
    accesses = 0
    pending = None
    registers = {}
    with open(fifo, encoding="ascii", errors="replace") as stream:
        for text in stream:
            match = TRACE_LINE.match(text)
            if match:
                instructions += 1
                since_record += 1
                pc = int(match.group(1), 16)
                word = words.get(pc)
                if word is None:
                    sys.exit(f"traces: {name}: executed address {pc:x} is not in the text")
                access = memory_access(word)
                pending = (pc, access) if access else None
                registers = {}
                continue
            if pending is None or not text.startswith(" x"):
                continue
            for number, value in REG_PAIR.findall(text):
                registers[int(number)] = int(value, 16)
            if len(registers) < 32:
                continue

            # Registers complete: form the address and filter it
            pc, (is_store, rs1, offset) = pending
            pending = None
            accesses += 1
            virtual = (registers[rs1] + offset) & (2**64 - 1)
            physical, huge = translate(virtual)
            line = physical >> 6
            if l1.access(line):
                idle = min(since_record // INSNS_PER_CYCLE, IDLE_MAX)
                records.append((idle, pc >> 1, line, int(huge), "S" if is_store else "L"))
                since_record = 0

    qemu.wait()
    if qemu.returncode != 0:
        sys.exit(f"traces: {name}: qemu exited with {qemu.returncode}")
    if not records:
        sys.exit(f"traces: {name}: no records")
    log(f"{name}: {instructions} instructions, {accesses} data accesses, "
        f"{len(records)} L2 records")
    return records, instructions, accesses


def main():
    for tool in (CC, OBJDUMP, QEMU):
        if shutil.which(tool) is None:
            sys.exit(f"traces: {tool} is not on PATH (Debian gcc-riscv64-unknown-elf, qemu-user)")
    TRACES.mkdir(parents=True, exist_ok=True)
    BUILD.mkdir(parents=True, exist_ok=True)
    with tempfile.TemporaryDirectory(dir=BUILD) as scratch:
        for name in NAMES:
            records, instructions, accesses = trace_kernel(name, pathlib.Path(scratch))
            path = TRACES / f"{name}.trc"
            with path.open("w") as out:
                out.write(f"# Generated by dv/scripts/make_traces.py from kernels/{name}.c, "
                          "do not edit\n")
                out.write(f"# {instructions} instructions, {accesses} data accesses, "
                          f"{len(records)} records after the L1D filter\n")
                out.write("# idle pc line huge access asid\n")
                for idle, pc, line, huge, kind in records:
                    out.write(f"{idle} {pc:x} {line:x} {huge} {kind} {ASID:x}\n")
            log(f"wrote {path.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
