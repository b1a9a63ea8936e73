#!/usr/bin/env python3
"""Merges the coverage that run_tests.sh wrote for every test and checks it against the goal.

Lines and branches are verilator_coverage's own point types: a line point is one block of
statements or one case item, and a branch point is one arm of an if or of a ?: operator. A point
is named by its file, line, column and kind, and is hit when any instance in any test hits it.
Files under rtl/chk/ count only for their cover properties.
"""
import collections
import os
import subprocess
import sys
import time
from pathlib import Path

GOAL = 90.0
BUILD = Path(os.environ.get("BUILD", "build/cov"))
WAIVERS = Path("dv/coverage_waivers.txt")


def read_points(path):
    points = collections.Counter()
    for text in open(path, encoding="utf-8", errors="replace"):
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(pair.split("\x02", 1) for pair in key.split("\x01") if pair)
        name = os.path.relpath(fields["f"]) if fields["f"].startswith("/") else fields["f"]
        point = (name, int(fields["l"]), int(fields["n"]), fields["t"], fields.get("o", ""))
        points[point] += int(count)
    return points


def below_goal(hit, total):
    return not total or 100.0 * hit / total < GOAL


def main():
    start = time.time()
    (BUILD / "annotate").mkdir(parents=True, exist_ok=True)
    for old in (BUILD / "annotate").iterdir():
        old.unlink()

    # Tests, named as run_tests.sh names them
    tests = [f"unit-{u}" for u in os.environ["UNIT_TESTS"].split()]
    tests += [f"top-{entry.replace(':', '-')}" for entry in os.environ["TOP_TESTS"].split()]
    report = []
    silent = [name for name in tests if not (BUILD / "data" / f"{name}.dat").exists()]

    # Merge with the tool, then count from the merged file
    data_files = sorted(str(path) for path in (BUILD / "data").glob("*.dat"))
    merged = BUILD / "merged.dat"
    if not data_files:
        print("\n".join(report + ["coverage FAIL: no test wrote coverage data"]))
        return 1
    subprocess.run(["verilator_coverage", "--write", str(merged), *data_files], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(BUILD / "annotate"), str(merged)],
                   stdout=subprocess.DEVNULL)
    hits = read_points(merged)
    reach = collections.Counter()
    for path in data_files:
        reach.update({file for (file, *_), count in read_points(path).items() if count})

    # Waivers: file:line or file:first-last, kind, reason
    waivers = {}
    for number, text in enumerate(open(WAIVERS), 1):
        if not text.strip() or text.startswith("#"):
            continue
        where, kind, *reason = text.split()
        if kind not in ("line", "branch", "cover") or not reason:
            print(f"FAIL coverage: {WAIVERS}:{number} needs file:line, line, branch or cover, and a reason")
            return 1
        file, lines = where.rsplit(":", 1)
        first, _, last = lines.partition("-")
        waivers[(file, int(first), int(last or first), kind)] = False

    def waiver_for(file, line, kind):
        return next((key for key in waivers if key[0] == file and key[3] == kind
                     and key[1] <= line <= key[2]), None)

    # Per file and per unit
    table = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    covers = {}
    for point, count in hits.items():
        file, line, _, kind, comment = point
        if kind == "user" and file.startswith("rtl/"):
            covers[(file, line, comment)] = count
        if kind not in ("line", "branch") or not file.startswith("rtl/") or file.startswith("rtl/chk/"):
            continue
        waiver = waiver_for(file, line, kind)
        if waiver and not count:
            waivers[waiver] = True
            table[file][4] += 1
            continue
        offset = 0 if kind == "line" else 2
        table[file][offset] += count > 0
        table[file][offset + 1] += 1

    def percent(hit, total):
        return f"{hit:5}/{total:<5} {100.0 * hit / total:5.1f}%" if total else f"{'-':>18}"

    report.append(f"{'file':40} {'lines':>18}   {'branches':>18}   waived  tests")
    total = [0, 0, 0, 0, 0]
    units = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    sources = sorted(str(path) for path in Path("rtl").rglob("*.sv") if path.parts[1] != "chk")
    for file in sources:
        counts = table[file]
        unit = os.path.dirname(file)
        for index in range(5):
            total[index] += counts[index]
            units[unit][index] += counts[index]
        note = "" if counts[1] + counts[3] else "  no points"
        report.append(f"{file:40} {percent(*counts[0:2])}   {percent(*counts[2:4])}   "
                      f"{counts[4]:6} {reach[file]:6}{note}")
    report.append("")
    for unit, counts in sorted(units.items()):
        report.append(f"{unit + '/':40} {percent(*counts[0:2])}   {percent(*counts[2:4])}   {counts[4]:6}")
    report.append(f"{'total':40} {percent(*total[0:2])}   {percent(*total[2:4])}   {total[4]:6}")

    # Cover properties of the checkers
    missed = []
    waived_covers = []
    for (file, line, name), count in sorted(covers.items()):
        if count:
            continue
        waiver = waiver_for(file, line, "cover")
        if waiver:
            waivers[waiver] = True
            waived_covers.append(f"{file}:{line} {name}")
        else:
            missed.append(f"{file}:{line} {name}")
    hit = len(covers) - len(missed) - len(waived_covers)
    report.append(f"cover properties: {hit} of {len(covers)} hit, {len(waived_covers)} waived")
    report += [f"  never hit: {text}" for text in missed]
    report += [f"  waived: {text}" for text in waived_covers]
    report += [f"stale waiver, no uncovered point: {file}:{first}{'' if first == last else f'-{last}'} {kind}"
               for (file, first, last, kind), used in waivers.items() if not used]

    # Verdict
    problems = []
    if below_goal(*total[0:2]):
        problems.append(f"lines below {GOAL:.0f}%")
    if below_goal(*total[2:4]):
        problems.append(f"branches below {GOAL:.0f}%")
    if missed:
        problems.append(f"cover properties never hit: {len(missed)}")
    if silent:
        problems.append(f"no coverage data from {' '.join(silent)}")
    report.append(f"coverage {'FAIL: ' + ', '.join(problems) if problems else 'PASS'}"
                  f" ({time.time() - start:.0f} s to merge)")
    (BUILD / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
