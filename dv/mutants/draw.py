#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import csv
import pathlib
import random
import re
import subprocess
import sys
import tempfile

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\bif\s*\(|\bcase\b|state|_valid|_ready|_req|_ack|_en\b|1'b[01]")
SKIP = re.compile(r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|`|module|endmodule|"
                  r"genvar|integer|function|endfunction|generate|endgenerate|\s*for\b|\.|\)|assert|a_)")
SEP = "\x1f"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]


def position(code, old):
    """Index of the occurrence of old that a fault may replace, or -1."""
    assign = re.match(r"^\s*[\w\[\]:+\-*{}, ]*?\s*<=", code)
    index = code.find(old)
    while index >= 0:
        if old == "<=" and assign and index == assign.end() - 2:
            pass
        elif old == "!" and code[index + 1:index + 2] == "=":
            pass
        else:
            return index
        index = code.find(old, index + 1)
    return -1


def mutate(text, old, new):
    """Replace the chosen occurrence of old in one line."""
    index = position(text.split("//")[0], old)
    return text[:index] + new + text[index + len(old):]


def candidates(path):
    """Yield (line number, text, kind, old, new) for lines an operator applies to."""
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP.match(text):
            continue
        code = text.split("//")[0]
        for old, new in OPERATORS:
            if position(code, old) >= 0:
                kind = "control" if CONTROL.search(code) else "data"
                yield number, text, kind, old, new
                break


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", type=int, required=True, help="seed of the bytes fed to shuf")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--unit", action="append", nargs=3, metavar=("UNIT", "TEST", "FILES"),
                        required=True, help="unit name, its test target, and a glob of its RTL")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = []
    if table.exists():
        with table.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    drawn = {(row["file"], row["line"]) for row in rows}

    # List every candidate line once, tagged with its unit
    pool = []
    for unit, test, pattern in args.unit:
        for path in sorted(pathlib.Path(".").glob(pattern)):
            for number, text, kind, old, new in candidates(path):
                if (str(path), str(number)) not in drawn:
                    pool.append(SEP.join([unit, test, str(path), str(number), kind, old, new]))
    if not pool:
        sys.exit("draw: no candidate lines")

    # Draw with shuf, then take half control and half data lines
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(args.seed).randbytes(1 << 20))
        source.flush()
        shuffled = subprocess.run(["shuf", "--random-source=" + source.name], input="\n".join(pool) + "\n",
                                  capture_output=True, text=True, check=True).stdout.splitlines()
    # Fill the table up to the count, half control and half data, after the rows it holds
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    for row in rows:
        want[row["kind"]] -= 1
    want = {kind: max(0, number) for kind, number in want.items()}
    if not any(want.values()):
        sys.exit("draw: the table already holds the count")
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for entry in shuffled:
        unit, test, path, number, kind, old, new = entry.split(SEP)
        if want[kind] == 0:
            continue
        text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
        rows.append({"id": str(next_id), "unit": unit, "file": path, "line": number, "kind": kind,
                     "old": text.strip(), "new": mutate(text, old, new).strip(), "test": test})
        next_id += 1
        want[kind] -= 1
        if not any(want.values()):
            break

    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(rows)} rows in {table}")


if __name__ == "__main__":
    main()
