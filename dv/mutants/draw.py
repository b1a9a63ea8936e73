#!/usr/bin/env python3
"""Draws mutant lines from the RTL and appends them to mutants.tsv.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from data logic, and each gets the first operator of
OPERATORS that matches it. Existing rows are kept, so a later draw only adds.
"""
import argparse
import hashlib
import re
import subprocess
import tempfile
from pathlib import Path

# (old, new) in priority order; the first match on a line is its fault
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|last|first|fail|count|credit|done|start)\b|_q\b")
SKIP = re.compile(r"^\s*(//|input|output|parameter|localparam|import|module|endmodule|typedef|for \(|logic\b.*;\s*$)")

# Units whose lines are drawn, and the test that must catch a fault in a file
UNITS = ["aes", "keymgr", "ingress", "ctx", "scope", "tweak", "seq", "egress", "regs", "cts"]
GENERATED = {"rtl/tweak/sj_alpha_pow_table.sv"}


def test_for(path):
    unit = path.split("/")[1]
    name = path.split("/")[-1]
    if unit == "aes":
        return "unit-aes_dec" if "dec" in name or "inv" in name else "unit-aes_enc"
    if unit == "tweak":
        return "unit-jump" if "jump" in name else "unit-tweak"
    if unit == "seq":
        return "unit-seq_enc"
    if unit == "regs":
        return "top-small-regs"
    return f"unit-{unit}"


def candidates(root, units):
    lines = []
    for unit in units:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            if str(path.relative_to(root)) in GENERATED:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or "assert" in text:
                    continue
                for old, new in OPERATORS:
                    if old in text:
                        kind = "control" if CONTROL.search(text) else "data"
                        lines.append((kind, str(path.relative_to(root)), number, text, old, new, unit))
                        break
    return lines


def shuffled(items, seed):
    # shuf reads its randomness from a fixed byte stream so that a draw repeats
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(4096))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        feed = "\n".join(str(index) for index in range(len(items)))
        out = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input=feed, capture_output=True, text=True, check=True,
        ).stdout.split()
    return [items[int(index)] for index in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", nargs="+", default=UNITS)
    args = parser.parse_args()

    root = Path(__file__).resolve().parents[2]
    table = root / "dv" / "mutants" / "mutants.tsv"
    rows = table.read_text().splitlines() if table.exists() else []
    header = "id\tunit\tfile\tline\told\tnew\ttest"
    existing = {tuple(row.split("\t")[2:4]) for row in rows[1:]}
    next_id = max((int(row.split("\t")[0][1:]) + 1 for row in rows[1:]), default=0)

    pool = [c for c in candidates(root, args.units) if (c[1], str(c[2])) not in existing]
    picked = []
    for kind in ("control", "data"):
        share = args.count // 2 if kind == "control" else args.count - args.count // 2
        picked += shuffled([c for c in pool if c[0] == kind], args.seed)[:share]

    out = rows if rows else [header]
    for offset, (kind, path, number, text, old, new, unit) in enumerate(picked):
        mutated = text.replace(old, new, 1)
        out.append("\t".join([f"M{next_id + offset:02d}", unit, path, str(number),
                              text.strip(), mutated.strip(), test_for(path)]))
    table.write_text("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
