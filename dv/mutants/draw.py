#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing and append them to table.tsv.

Lines are drawn per unit with shuf on a fixed seed. Each drawn line gets the
first operator of the fixed list that applies to it. Half of every unit's
share comes from control lines and half from data lines. Rows already in the
table are kept, so a later draw only adds rows.
"""

import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
FIELDS = ["id", "file", "line", "class", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"<=(?!\s*[^=]*;)", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"\^", "|"),
    (r"\+(?![+:])", "-"),
]

CONTROL = re.compile(
    r"\b(if|case|else)\b|\?|valid|ready|state|_en\b|enable|ptr|count|pin|used|"
    r"full|empty|hit|drop|grant|busy|lru|flag|close|kill|alloc|dead|train")
SKIP = re.compile(r"^\s*(//|`|assert|cover|\$|import|localparam|parameter|typedef)|"
                  r"\b(assert|cover)\s+property|\$display|\$error|\$fatal")


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return new + ("//" + comment if comment else "")
    return None


def lines_of(path, wanted):
    rows = []
    in_assert = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if "`YD_" in text or "assert property" in text:
            in_assert = not text.rstrip().endswith(")") or in_assert
            continue
        if in_assert:
            in_assert = not text.rstrip().endswith(")")
            continue
        if SKIP.search(text) or mutate(text) is None:
            continue
        kind = "control" if CONTROL.search(text) else "data"
        if kind == wanted:
            rows.append(f"{number}")
    return rows


def shuffle(items, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    tmp = ROOT / "build" / "mutants" / "seed.bin"
    tmp.parent.mkdir(parents=True, exist_ok=True)
    tmp.write_bytes(source)
    proc = subprocess.run(["shuf", f"--random-source={tmp}"], input="\n".join(items),
                          capture_output=True, text=True, check=True)
    return proc.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--file", required=True, help="RTL file relative to the root")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that is expected to catch them")
    parser.add_argument("--seed", default="yardarm")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows}
    path = ROOT / args.file
    source = path.read_text().splitlines()
    added = 0
    for kind, share in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
        picked = 0
        for number in shuffle(lines_of(path, kind), f"{args.seed}-{args.file}-{kind}"):
            if picked == share:
                break
            if (args.file, number) in taken:
                continue
            old = source[int(number) - 1].strip()
            rows.append({"id": f"m{len(rows) + 1:02d}", "file": args.file, "line": number,
                         "class": kind, "old": old, "new": mutate(old).strip(),
                         "test": args.test})
            taken.add((args.file, number))
            picked += 1
            added += 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: added {added} rows for {args.file}")


if __name__ == "__main__":
    main()
