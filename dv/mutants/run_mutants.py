#!/usr/bin/env python3
"""Apply each row of mutants.tsv to a copy of the tree and run its test there."""

import concurrent.futures
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import last_durations, parse_builds, parse_tests  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
MAX_WAIVED = 2
WORK = os.path.join(os.environ.get("SR_BUILD_DIR", os.path.join(ROOT, "build")), "mutants")


def run(row):
    ident, path, number, old, new, test = (row["id"], row["file"], int(row["line"]),
                                           row["old"], row["new"], row["test"])
    if test == "eqy":
        result = subprocess.run(["bash", "dv/mutants/prove_equivalent.sh", ident],
                                cwd=ROOT, capture_output=True, text=True)
        if result.returncode == 0:
            return ident, "equivalent", "proved equivalent by eqy in both builds"
        return ident, "survived", "not proved equivalent"
    copy = os.path.join(WORK, ident)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder))
    target = os.path.join(copy, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    if number > len(lines) or lines[number - 1].strip() != old:
        # Edits above the line move it; follow the text when it is still unique
        matches = [n for n, text in enumerate(lines, 1) if text.strip() == old]
        if len(matches) != 1:
            return ident, "stale", f"line {number} of {path} is gone or no longer unique"
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    # Each copy builds in its own tree, whatever build folder the caller uses
    env = {k: v for k, v in os.environ.items() if k not in ("SR_BUILD_DIR", "SR_COVERAGE")}
    result = subprocess.run([sys.executable, "dv/run_tests.py", "--jobs", "1", test],
                            cwd=copy, capture_output=True, text=True, env=env)
    output = result.stdout
    if "build " in output and "FAILED" in output.split("\n")[0]:
        return ident, "no-build", "the mutant does not build"
    if "time-out" in output:
        return ident, "survived", "wall-clock time-out is no kill"
    if result.returncode != 0 and "FAIL " in output:
        reason = [l for l in output.split("\n") if l.startswith("FAIL ")][0]
        return ident, "killed", reason
    return ident, "survived", "test passed"


def longest_first(rows):
    """Order rows by the last known time of their test's build and run, so that the rows
    on the mesh and label benches do not form the tail."""
    builds = parse_builds()
    tests = {t["name"]: t for t in parse_tests(builds)}
    durations = last_durations()

    def cost(row):
        test = tests.get(row["test"])
        if test is None:
            return (False, 0.0)
        build = test["build"]
        seconds = durations.get(f"build:{build}", 0.0) + durations.get(test["name"], 0.0)
        return ("--hierarchical" in builds[build]["args"], seconds)

    return sorted(rows, key=cost, reverse=True)


def main():
    with open(TABLE) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle]
    rows = [dict(zip(lines[0], line)) for line in lines[1:]]
    with open(WAIVERS) as handle:
        waived = dict(line.rstrip("\n").split("\t", 1) for line in handle.readlines()[1:])
    selected = [r for r in rows if len(sys.argv) < 2 or r["id"] in sys.argv[1:]]
    # A waived row is not run and counts as neither passed nor failed
    for ident in sorted(waived):
        if any(r["id"] == ident for r in selected):
            print(f"{ident} waived: {waived[ident]}")
    selected = longest_first([r for r in selected if r["id"] not in waived])
    os.makedirs(WORK, exist_ok=True)
    killed = equivalent = survived = broken = 0
    jobs = int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2)))
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        results = sorted(pool.map(run, selected))
        for ident, status, reason in results:
            print(f"{ident} {status}: {reason}")
            if status == "killed":
                killed += 1
            elif status == "equivalent":
                equivalent += 1
            elif status == "survived":
                survived += 1
            else:
                broken += 1
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
        broken += len(waived) - MAX_WAIVED
    print(f"{killed} killed, {equivalent} proved equivalent, {len(waived)} waived, "
          f"{survived} survived, {broken} not run")
    print(f"{killed + equivalent} passed, {survived + broken} failed")
    return 0 if survived == 0 and broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
