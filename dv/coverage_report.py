#!/usr/bin/env python3
"""Merge the Verilator coverage files of a test run and report line and branch coverage of rtl/."""

import glob
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("SR_BUILD_DIR", os.path.join(ROOT, "build"))
TARGET = 90.0


def main():
    data = sorted(glob.glob(os.path.join(BUILD, "coverage", "*.dat")))
    if not data:
        print("no coverage data found")
        print("0 passed, 1 failed")
        return 1
    info = os.path.join(BUILD, "coverage", "merged.info")
    subprocess.run(["verilator_coverage", "--write-info", info] + data, check=True)

    totals = {}
    current = None
    with open(info) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                path = os.path.relpath(line[3:], ROOT)
                current = path if path.startswith("rtl" + os.sep) else None
                if current:
                    totals.setdefault(current, [0, 0, 0, 0])
            elif current and line.startswith("DA:"):
                hits = int(line.split(",")[1])
                totals[current][0] += 1
                totals[current][1] += hits > 0
            elif current and line.startswith("BRDA:"):
                taken = line.split(",")[3]
                totals[current][2] += 1
                totals[current][3] += taken not in ("-", "0")

    if not totals:
        print("no rtl/ source in the coverage data")
        print("0 passed, 1 failed")
        return 1

    lines = hit_lines = branches = hit_branches = 0
    print(f"{'file':36} {'lines':>14} {'branches':>14}")
    for path, (found, hit, brf, brh) in sorted(totals.items()):
        lines += found
        hit_lines += hit
        branches += brf
        hit_branches += brh
        line_pct = 100.0 * hit / found if found else 100.0
        branch_pct = 100.0 * brh / brf if brf else 100.0
        print(f"{path:36} {hit:5}/{found:<5} {line_pct:5.1f}% {brh:5}/{brf:<5} {branch_pct:5.1f}%")
    line_pct = 100.0 * hit_lines / lines if lines else 0.0
    branch_pct = 100.0 * hit_branches / branches if branches else 100.0
    print(f"MEASURE coverage lines {line_pct:.1f}% branches {branch_pct:.1f}% (target {TARGET:.0f}%)")
    ok = line_pct >= TARGET and branch_pct >= TARGET
    print(f"{int(ok)} passed, {int(not ok)} failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
