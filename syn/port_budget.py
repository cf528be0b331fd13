#!/usr/bin/env python3
# Port budgets of the units of yd_pf

import sys
from pathlib import Path

# Rounding of the figures read from OpenSTA
ROUND_PS = 0.2

FIELDS = ["instance", "module", "port", "direction", "kind", "driver", "far",
          "arrival_max", "arrival_min", "required_driver", "required_loads", "hold_slack",
          "crossings_before", "crossings_after", "fraction", "arrival_min_internal"]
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
    for name in ("period", "setup_uncertainty", "hold_uncertainty", "skew", "wire", "reserve"):
        if name not in wc_header:
            sys.exit(f"budget: {wc_path} gives no {name}")
    period = float(wc_header["period"])
    setup_margin = float(wc_header["setup_uncertainty"])
    hold_margin = float(wc_header["hold_uncertainty"])
    skew = float(wc_header["skew"])
    wire = float(wc_header["wire"])
    reserve = float(wc_header["reserve"])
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

    # Place the boundary time of every net between units at its driver. The
    # driving side takes the share (kb + 1) / (kb + 1 + ka) of the slack,
    # where kb counts the crossings before the driver and ka those from the
    # driver on, its own included.
    failures = []
    no_room = []
    no_room_instances = set()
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
        inside = bit["driver"].split("/", 1)[0] == bit["instance"]
        if inside != (bit["direction"] == "output"):
            failures.append(f"{name}: {bit['direction']} driven by {bit['driver']}")
            continue
        arrival = float(bit["arrival_max"])
        required = float(bit["required_driver"])
        try:
            before = int(bit["crossings_before"])
            after = int(bit["crossings_after"])
            fraction = float(bit["fraction"])
        except ValueError:
            failures.append(f"{name}: no crossing counts at {bit['driver']}")
            continue
        if before < 0 or after < 1 or abs(fraction - (before + 1) / (before + 1 + after)) > 1e-4:
            failures.append(f"{name}: {before} crossings before and {after} after"
                            f" {bit['driver']} do not give the fraction {fraction}")
            continue
        fraction = (before + 1) / (before + 1 + after)

        # Split a net without room halfway, so that both of its units fail
        if required >= arrival:
            boundary = arrival + (required - arrival) * fraction
        else:
            boundary = (arrival + required) / 2

        # The earliest arrival that the driving unit promises at its pin. A path
        # that enters the driving unit through a port has had the skew taken
        # off at that port, so the unit can promise no more than its block
        # arrival less the skew on it. Where such a path is the earliest, or
        # the only one, the promise is the block arrival less the skew.
        earliest = float(corner_bit["arrival_min"])
        internal = corner_bit["arrival_min_internal"]
        through_first = internal == "-" or earliest < float(internal) - ROUND_PS
        promise = earliest - skew if through_first else earliest
        # The receiving unit takes the skew off the promise once for the paths
        # that start in the driving unit. Where every path enters the driving
        # unit through a port, the skew is already off at that port.
        received = promise if internal == "-" else promise - skew
        budget = {"kind": kind, "arrival": arrival, "required": required, "before": before,
                  "after": after, "fraction": fraction, "boundary": boundary,
                  "earliest": earliest, "promise": promise, "received": received,
                  "through": "only" if internal == "-" else ("first" if through_first else "-"),
                  "hold_spare": float(corner_bit["hold_slack"]) - (earliest - received)}
        if bit["direction"] == "output":
            budget["allowance"] = boundary
            budget["margin"] = boundary - arrival
        else:
            budget["allowance"] = period - boundary - skew - wire
            budget["margin"] = float(bit["required_loads"]) - boundary - skew - wire
        budgets[key] = budget
        if required < arrival - ROUND_PS:
            no_room.append(f"{name}: required {required:.1f} ps before arrival {arrival:.1f} ps"
                           f" at {bit['driver']}")
            no_room_instances.add(bit["instance"])
            no_room_instances.update(far.split("/", 1)[0] for far in bit["far"].split(",")
                                     if far != "-" and not far.startswith("top:"))

    # Pair every receiving bit with the driving bit on its net
    pairs = []
    for key, bit in sorted(wc.items()):
        if bit["direction"] != "input" or budgets.get(key, {}).get("kind") != "timed":
            continue
        for far in bit["far"].split(","):
            if far.startswith("top:") or far == "-":
                continue
            driver = budgets.get(tuple(far.split("/", 1)))
            if driver is None or driver["kind"] != "timed":
                failures.append(f"{bit['instance']}/{bit['port']}: driven by {far}, which has "
                                f"no budget")
                continue
            receiver = budgets[key]
            receiver_pin = f"{bit['instance']}/{bit['port']}"
            pairs.append((far, receiver_pin, driver, receiver))

            # Check the net: the allowances, S and W within the cycle, and the
            # receiver's earliest arrival at most the driver's promise, less
            # the skew where paths start in the driving unit
            total = driver["allowance"] + receiver["allowance"] + skew + wire
            if total > period + ROUND_PS:
                failures.append(f"{far} to {receiver_pin}: allowances, skew and wire"
                                f" {total:.1f} ps exceed the cycle")
            charged = 0.0 if driver["through"] == "only" else skew
            if receiver["received"] > driver["promise"] - charged + ROUND_PS:
                failures.append(f"{far} to {receiver_pin}: earliest {receiver['received']:.1f}"
                                f" ps received against a promise of {driver['promise']:.1f} ps")

    if failures:
        for failure in failures:
            print(f"budget: FAIL {failure}", file=sys.stderr)
        sys.exit(f"budget: {len(failures)} port bits fail")

    # A net whose required time lies before its arrival cannot be shared
    # between its units. Its boundary time lies halfway, so both units
    # get their budgets and fail their sign-off on that net, and the step
    # fails once every file is written.
    for failure in no_room:
        print(f"budget: FAIL {failure}", file=sys.stderr)

    # Write the constraints and the table of every unit asked for
    out_dir.mkdir(parents=True, exist_ok=True)
    for module in units:
        instance = next(iter(modules[module]))
        keys = sorted(key for key in wc if key[0] == instance)
        counts = {}
        lines = [f"# Port budgets of {module} from the block's timing of instance {instance}",
                 f"# Cycle {period:.0f} ps, skew {skew:.0f} ps, wire {wire:.0f} ps, reserve"
                 f" {reserve:.0f} ps, setup uncertainty {setup_margin:.0f} ps, hold uncertainty"
                 f" {hold_margin:.0f} ps"]
        table = [f"# Nets of {module} (ps; WC figures at the driver, earliest from BC)",
                 "\t".join(["port", "direction", "kind", "far_pins", "arrival_wc", "required_wc",
                            "crossings_before", "crossings_after", "fraction", "boundary",
                            "allowance", "margin", "earliest_bc", "promise_bc", "received_bc",
                            "through", "hold_spare_bc"])]
        for key in keys:
            bit = wc[key]
            budget = budgets[key]
            kind = budget["kind"]
            counts[kind] = counts.get(kind, 0) + 1
            port = bit["port"]
            if kind != "timed":
                lines.append(f"# {bit['direction']} {port}: {kind}, keeps the delays of the"
                             f" block's ports")
                table.append("\t".join([port, bit["direction"], kind, bit["far"]] + ["-"] * 13))
                continue
            if bit["direction"] == "input":
                command = "set_input_delay"
                maximum = budget["boundary"] + skew + wire
                minimum = budget["received"]
            else:
                command = "set_output_delay"
                maximum = period - setup_margin - budget["boundary"]
                minimum = hold_margin - budget["promise"]
            for bound, value in (("max", maximum), ("min", minimum)):
                lines.append(f"{command} -clock clk -reference_pin $reference_pin -{bound} "
                             f"{value:.1f} [get_ports {{{port}}}]")
            table.append("\t".join(
                [port, bit["direction"], kind, bit["far"], f"{budget['arrival']:.1f}",
                 f"{budget['required']:.1f}", str(budget["before"]), str(budget["after"]),
                 f"{budget['fraction']:.4f}"]
                + [f"{budget[name]:.1f}" for name in ("boundary", "allowance", "margin",
                                                      "earliest", "promise", "received")]
                + [budget["through"], f"{budget['hold_spare']:.1f}"]))
        summary = ", ".join(f"{kind} {count}" for kind, count in sorted(counts.items()))
        lines.append(f"# Port bits: {summary}")
        if instance in no_room_instances:
            lines.append("# FAIL: a net of this unit has its required time before its"
                         " arrival, so this budget cannot be met")
            summary += ", FAILS on a net without room"
        (out_dir / f"{module}.sdc").write_text("\n".join(lines) + "\n")
        (out_dir / f"{module}.nets").write_text("\n".join(table) + "\n")
        print(f"budget: {module}, {summary}, written to {out_dir / (module + '.sdc')}")

    # Write the pairs of the block
    pair_lines = ["\t".join(["driver_pin", "receiver_pin", "crossings_before",
                             "crossings_after", "fraction", "boundary", "driver_allowance",
                             "receiver_allowance", "total", "earliest_bc", "promise_bc",
                             "received_bc", "through"])]
    for driver_pin, receiver_pin, driver, receiver in pairs:
        total = driver["allowance"] + receiver["allowance"] + skew + wire
        pair_lines.append("\t".join([driver_pin, receiver_pin, str(driver["before"]),
                                     str(driver["after"]), f"{driver['fraction']:.4f}"] + [
            f"{value:.1f}" for value in (driver["boundary"], driver["allowance"],
                                         receiver["allowance"], total, driver["earliest"],
                                         driver["promise"], receiver["received"])]
            + [driver["through"]]))
    (out_dir / "pairs.nets").write_text("\n".join(pair_lines) + "\n")

    # Print the tightest bits and the smallest margins
    timed = {key: budget for key, budget in budgets.items() if budget["kind"] == "timed"}
    print(f"budget: {len(timed)} timed port bits, {len(pairs)} unit-to-unit pairs, reserve"
          f" {reserve:.0f} ps per crossing")
    longest = max(((budget["before"] + budget["after"], f"{key[0]}/{key[1]}")
                   for key, budget in timed.items()), default=(0, "-"))
    print(f"budget: up to {longest[0]} crossings on one path, through {longest[1]}")
    tightest = sorted((budget["required"] - budget["arrival"], f"{key[0]}/{key[1]}")
                      for key, budget in timed.items())
    for slack, name in tightest[:10]:
        print(f"budget: slack {slack:8.1f} ps at {name}")
    for direction, label in (("output", "driving"), ("input", "receiving")):
        margins = sorted((budget["margin"], budget["allowance"], f"{key[0]}/{key[1]}")
                         for key, budget in timed.items() if wc[key]["direction"] == direction)
        for margin, allowance, name in margins[:3]:
            print(f"budget: {label} allowance {allowance:.1f} ps, {margin:.1f} ps over own"
                  f" delay, at {name}")
    short = sorted((budget["hold_spare"], f"{key[0]}/{key[1]}") for key, budget in
                   timed.items() if wc[key]["direction"] == "input" and budget["hold_spare"] < 0)
    print(f"budget: {len(short)} input bits need hold delay in their unit for the skew")
    for through, label in (("only", "only through paths"), ("first", "a through path first")):
        count = sum(1 for key, budget in timed.items()
                    if wc[key]["direction"] == "output" and budget["through"] == through)
        print(f"budget: {count} output bits with {label}, promising the block arrival less"
              f" the skew")

    if no_room:
        failed = sorted(module for module in units
                        if next(iter(modules[module])) in no_room_instances)
        sys.exit(f"budget: {len(no_room)} port bits have no room, in {' '.join(failed)}")


if __name__ == "__main__":
    main()
