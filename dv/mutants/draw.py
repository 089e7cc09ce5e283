#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a unit's RTL; each gets the first operator of
a fixed list, in a seeded order, that changes it. Half of a draw comes from
control lines (conditions, state, handshakes and register updates), and an
odd count gives its extra row to control. Rows are appended to mutants.tsv,
and the script rewrites none of them. The test column takes TEST as given
and is set by hand where a draw names none.

    draw.py UNIT COUNT TEST SEED
    draw.py --files PATH... -- LABEL COUNT TEST SEED

The second form draws across the listed files, leaving out lines that the
table already holds, and writes a comment line with its own command above
its rows so that the draw can be repeated.
"""
import os
import random
import re
import subprocess
import sys

OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "),
    (" > ", " >= "), ("&&", "||"), ("||", "&&"), (" + ", " - "), (" - ", " + "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("!", ""), ("~", ""),
]
CONTROL = re.compile(r"\b(if|case|else)\b|_valid|_ready|state|_q <= |<= .*\?")
NONBLOCKING = re.compile(r"^\s*[\w\[\]:+\-\s]+<=")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire\s+\[|reg\s+\[|module|endmodule|end\b|begin\b|\)|\.)")


def candidates(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body = text.rstrip("\n")
            if SKIP.match(body) or "<=" not in body and "=" not in body and "if" not in body:
                continue
            assign = NONBLOCKING.match(body)
            tail = body[assign.end():] if assign else body
            if any(old in tail for old, _ in OPERATORS):
                rows.append((number, body, bool(CONTROL.search(body))))
    return rows


def shuf(items, seed):
    data = "".join(f"{i}\n" for i in range(len(items)))
    out = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"], input=data,
                         capture_output=True, text=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def taken(table):
    if not os.path.exists(table):
        return set()
    rows = [row.split("\t") for row in open(table) if row.startswith("m")]
    return {(row[1], row[4]) for row in rows}


def main():
    table = "dv/mutants/mutants.tsv"
    args = sys.argv[1:]
    note = None
    if args[0] == "--files":
        split = args.index("--")
        files = sorted(args[1:split])
        args = args[split + 1:]
        note = "# draw.py --files " + " ".join(files) + " -- " + " ".join(args) + "\n"
    else:
        files = sorted(os.path.join(f"rtl/{args[0]}", name) for name in os.listdir(f"rtl/{args[0]}")
                       if name.endswith(".v"))
    unit, count, test, seed = args[0], int(args[1]), args[2], args[3]
    pool = [(path, *row) for path in files for row in candidates(path)]

    # Lines already in the table stay out of a draw over given files
    if note:
        existing = taken(table)
        pool = [row for row in pool if (row[0], row[2].strip()) not in existing]

    control = shuf([row for row in pool if row[3]], seed)
    data = shuf([row for row in pool if not row[3]], seed)
    picked = control[: (count + 1) // 2] + data[: count // 2]
    rng = random.Random(f"{unit}-{seed}")
    if not os.path.exists(table):
        with open(table, "w") as out:
            out.write("# Deliberate test bugs, one line each, applied only to a copy of the tree.\n")
            out.write("# id\tfile\tline\tkind\told text\tnew text\ttest that catches it\n")
    ids = [int(row.split("\t")[0][1:]) for row in open(table) if row.startswith("m")]
    next_id = max(ids, default=0) + 1
    with open(table, "a") as out:
        if note:
            out.write(note)
        for path, number, body, is_control in picked:
            order = OPERATORS[:]
            rng.shuffle(order)
            # the operator of a nonblocking assignment is never the one changed
            assign = NONBLOCKING.match(body)
            start = assign.end() if assign else 0
            for old, new in order:
                at = body.find(old, start)
                if at >= 0:
                    mutated = body[:at] + new + body[at + len(old):]
                    kind = "control" if is_control else "data"
                    out.write(f"m{next_id:02d}\t{path}\t{number}\t{kind}\t{body.strip()}\t{mutated.strip()}\t{test}\n")
                    next_id += 1
                    break


if __name__ == "__main__":
    main()
