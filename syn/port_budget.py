#!/usr/bin/env python3
# Port budgets of the units of yd_pf

import sys
from pathlib import Path

# Offset left between the reference flops of two units
SKEW_PS = 50.0
# Setup allowance of the route between two units
WIRE_PS = 100.0
# Rounding of the figures read from OpenSTA
ROUND_PS = 0.2

FIELDS = ["instance", "module", "port", "direction", "kind", "driver", "far",
          "arrival_max", "arrival_min", "required_max", "hold_slack", "drive_parties",
          "receive_parties"]
KEEP_KINDS = {"block_port", "constant", "unloaded", "reset"}


def read_raw(path, corner):
    header = {}
    bits = {}
    with open(path) as text:
        for number, line in enumerate(text, 1):
            line = line.rstrip("\n")
            if line.startswith("#"):
                words = line[1:].split()
                header.update(zip(words[0::2], words[1::2]))
                continue
            values = line.split("\t")
            if len(values) != len(FIELDS):
                sys.exit(f"budget: {path}:{number} does not parse")
            bit = dict(zip(FIELDS, values))
            bits[(bit["instance"], bit["port"])] = bit
    if header.get("corner") != corner or not bits:
        sys.exit(f"budget: {path} holds no {corner} figures")
    return header, bits


def main():
    wc_path, bc_path, out_dir, units = sys.argv[1], sys.argv[2], Path(sys.argv[3]), sys.argv[4:]
    wc_header, wc = read_raw(wc_path, "WC")
    bc_header, bc = read_raw(bc_path, "BC")
    period = float(wc_header["period"])
    setup_margin = float(wc_header["setup_uncertainty"])
    hold_margin = float(wc_header["hold_uncertainty"])
    if set(wc) != set(bc):
        sys.exit("budget: the WC and BC runs list different port bits")

    # Check the units asked for
    modules = {}
    for bit in wc.values():
        modules.setdefault(bit["module"], set()).add(bit["instance"])
    for module in units:
        if module not in modules:
            sys.exit(f"budget: no instance of {module} in the netlist")
        if len(modules[module]) > 1:
            sys.exit(f"budget: {module} has several instances, which one budget cannot serve")

    # Sort every bit and compute its allowance. The spare of a pin is the
    # cycle less the worst path through it, less the skew and the wire, and
    # each side of the pin takes half of it.
    failures = []
    budgets = {}
    for key, bit in sorted(wc.items()):
        corner_bit = bc[key]
        kind = bit["kind"]
        name = f"{bit['instance']}/{bit['port']}"
        if kind != corner_bit["kind"]:
            failures.append(f"{name}: {kind} at WC but {corner_bit['kind']} at BC")
            continue
        if kind in KEEP_KINDS:
            budgets[key] = {"kind": kind}
            continue
        if kind != "timed":
            failures.append(f"{name}: cannot be classified ({kind})")
            continue
        arrival = float(bit["arrival_max"])
        own_far = period - float(bit["required_max"])
        if bit["direction"] == "input":
            own, far = own_far, arrival
        else:
            own, far = arrival, own_far
        # Charge the skew and the wire once for every boundary that the
        # worst path through the pin crosses, and give every party on it an
        # equal share of the spare
        drive_parties = int(bit["drive_parties"])
        receive_parties = int(bit["receive_parties"])
        if bit["direction"] == "input":
            own_parties, far_parties = receive_parties, drive_parties
        else:
            own_parties, far_parties = drive_parties, receive_parties
        crossing = SKEW_PS + WIRE_PS
        own += (own_parties - 1) * crossing
        far += (far_parties - 1) * crossing
        spare = period - crossing - own - far
        allowance = own + spare * own_parties / (own_parties + far_parties)
        earliest = float(corner_bit["arrival_min"])
        budgets[key] = {
            "kind": kind, "own": own, "far": far, "parties": f"{own_parties}/{far_parties}", "spare": spare, "allowance": allowance,
            "earliest": earliest, "hold_spare": float(corner_bit["hold_slack"]) - SKEW_PS,
        }
        if spare < -ROUND_PS:
            failures.append(f"{name}: own {own:.1f} ps and far side {far:.1f} ps leave "
                            f"{spare:.1f} ps of the cycle after skew and wire")

    # Give a receiving pin at most the rest of the cycle after its driver's
    # allowance. The worst paths through the two pins can differ in their
    # parties, so the shares alone need not add up.
    for key, bit in sorted(wc.items()):
        budget = budgets.get(key, {})
        if bit["direction"] != "input" or budget.get("kind") != "timed":
            continue
        for far in bit["far"].split(","):
            driver = budgets.get(tuple(far.split("/", 1)), {})
            if driver.get("kind") != "timed":
                continue
            rest = period - SKEW_PS - WIRE_PS - driver["allowance"]
            if rest < budget["own"] - ROUND_PS:
                failures.append(f"{far} to {bit['instance']}/{bit['port']}: the driving"
                                f" allowance leaves {rest:.1f} ps for {budget['own']:.1f} ps")
            budget["allowance"] = min(budget["allowance"], rest)

    # Check that every pair of a driving and a receiving port on one net adds up
    pairs = []
    for key, bit in sorted(wc.items()):
        if bit["direction"] != "input" or budgets.get(key, {}).get("kind") != "timed":
            continue
        for far in bit["far"].split(","):
            if far.startswith("top:") or far == "-":
                continue
            instance, port = far.split("/", 1)
            driver = budgets.get((instance, port))
            if driver is None or driver["kind"] != "timed":
                failures.append(f"{bit['instance']}/{bit['port']}: driven by {far}, which has "
                                f"no budget")
                continue
            receiver = budgets[key]
            total = driver["allowance"] + receiver["allowance"] + SKEW_PS + WIRE_PS
            pairs.append((far, f"{bit['instance']}/{bit['port']}", driver, receiver, total))
            if total > period + ROUND_PS:
                failures.append(f"{far} to {bit['instance']}/{bit['port']}: allowances, skew "
                                f"and wire add up to {total:.1f} ps")

    if failures:
        for failure in failures:
            print(f"budget: FAIL {failure}", file=sys.stderr)
        sys.exit(f"budget: {len(failures)} port bits fail")

    # Write the constraints and the table of every unit asked for
    out_dir.mkdir(parents=True, exist_ok=True)
    for module in units:
        instance = next(iter(modules[module]))
        keys = sorted(key for key in wc if key[0] == instance)
        counts = {}
        lines = [f"# Port budgets of {module} from the block's timing of instance {instance}",
                 f"# Cycle {period:.0f} ps, skew {SKEW_PS:.0f} ps, wire {WIRE_PS:.0f} ps,"
                 f" setup uncertainty {setup_margin:.0f} ps, hold uncertainty"
                 f" {hold_margin:.0f} ps"]
        table = ["# Nets of {} (ps; own and far from WC timing, earliest from BC)".format(module),
                 "\t".join(["port", "direction", "kind", "far_pins", "parties", "own_wc", "far_wc",
                            "spare", "allowance", "far_allowance", "earliest_bc",
                            "hold_spare_bc"])]
        for key in keys:
            bit = wc[key]
            budget = budgets[key]
            kind = budget["kind"]
            counts[kind] = counts.get(kind, 0) + 1
            port = bit["port"]
            if kind != "timed":
                lines.append(f"# {bit['direction']} {port}: {kind}, keeps the delays of the"
                             f" block's ports")
                table.append("\t".join([port, bit["direction"], kind, bit["far"]] + ["-"] * 8))
                continue
            far_allowance = period - SKEW_PS - WIRE_PS - budget["allowance"]
            if bit["direction"] == "input":
                command = "set_input_delay"
                maximum = period - budget["allowance"]
                minimum = budget["earliest"] - SKEW_PS
            else:
                command = "set_output_delay"
                maximum = period - budget["allowance"] - setup_margin
                minimum = hold_margin - budget["earliest"]
            for bound, value in (("max", maximum), ("min", minimum)):
                lines.append(f"{command} -clock clk -reference_pin $reference_pin -{bound} "
                             f"{value:.1f} [get_ports {{{port}}}]")
            table.append("\t".join([port, bit["direction"], kind, bit["far"], budget["parties"]] + [
                f"{budget[name]:.1f}" for name in ("own", "far", "spare", "allowance")] + [
                f"{far_allowance:.1f}", f"{budget['earliest']:.1f}",
                f"{budget['hold_spare']:.1f}"]))
        summary = ", ".join(f"{kind} {count}" for kind, count in sorted(counts.items()))
        lines.append(f"# Port bits: {summary}")
        (out_dir / f"{module}.sdc").write_text("\n".join(lines) + "\n")
        (out_dir / f"{module}.nets").write_text("\n".join(table) + "\n")
        print(f"budget: {module}, {summary}, written to {out_dir / (module + '.sdc')}")

    # Write the pairs of the block and the smallest spares
    pair_lines = ["\t".join(["driver_pin", "receiver_pin", "driver_own_wc",
                             "receiver_own_wc", "driver_allowance", "receiver_allowance",
                             "total", "earliest_bc"])]
    for driver_pin, receiver_pin, driver, receiver, total in pairs:
        pair_lines.append("\t".join([driver_pin, receiver_pin] + [
            f"{value:.1f}" for value in (driver["own"], receiver["own"], driver["allowance"],
                                         receiver["allowance"], total, driver["earliest"])]))
    (out_dir / "pairs.nets").write_text("\n".join(pair_lines) + "\n")
    timed = sorted((budget["spare"], f"{key[0]}/{key[1]}") for key, budget in budgets.items()
                   if budget["kind"] == "timed")
    print(f"budget: {len(timed)} timed port bits, {len(pairs)} unit-to-unit pairs, all within"
          f" {period:.0f} ps")
    for spare, name in timed[:10]:
        print(f"budget: spare {spare:8.1f} ps at {name}")
    short = sorted((budget["hold_spare"], f"{key[0]}/{key[1]}") for key, budget in
                   budgets.items() if budget["kind"] == "timed"
                   and wc[key]["direction"] == "input" and budget["hold_spare"] < 0)
    print(f"budget: {len(short)} input bits need hold delay in their unit for the skew")


if __name__ == "__main__":
    main()
