#!/usr/bin/env python3
"""Build the Verilator testbenches named in dv/tests/*.builds and run dv/tests/*.list."""

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("SR_BUILD_DIR", os.path.join(ROOT, "build"))
VERILATOR = os.environ.get("VERILATOR", "verilator")
COVERAGE = os.environ.get("SR_COVERAGE") == "1"
DEFAULT_TIMEOUT = 900


def read_table(pattern):
    rows = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", pattern))):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if line:
                    rows.append((path, number, shlex.split(line)))
    return rows


def parse_builds():
    builds = {}
    for path, number, words in read_table("*.builds"):
        if len(words) < 3:
            sys.exit(f"{path}:{number}: a build needs a name, a top and sources")
        builds[words[0]] = {"top": words[1], "args": words[2:]}
    return builds


def parse_tests(builds):
    tests = []
    for path, number, words in read_table("*.list"):
        if len(words) < 2:
            sys.exit(f"{path}:{number}: a test needs a name and a build")
        name, build, rest = words[0], words[1], words[2:]
        if build not in builds:
            sys.exit(f"{path}:{number}: unknown build {build}")
        xfail = "xfail" in rest
        timeout = DEFAULT_TIMEOUT
        plusargs = []
        for word in rest:
            if word == "xfail":
                continue
            if word.startswith("timeout="):
                timeout = int(word.split("=", 1)[1])
            else:
                plusargs.append(word)
        tests.append({"name": name, "build": build, "plusargs": plusargs,
                      "xfail": xfail, "timeout": timeout})
    return tests


def build_one(name, spec, jobs):
    outdir = os.path.join(BUILD, "sim", name)
    # Verilator's hierarchical mesh build recurses without end when it is
    # rebuilt over an older output folder, so every build starts from an empty one
    shutil.rmtree(outdir, ignore_errors=True)
    os.makedirs(outdir, exist_ok=True)
    args = []
    for word in spec["args"]:
        args.append(word)
    # Verilator's hierarchical makefile gives the block's Verilation one rule with two
    # targets, which a parallel make can run twice at once, so the two runs overwrite each
    # other's output and the top links against a broken block library. Hierarchical builds
    # therefore make with one job and keep the parallel Verilation.
    if "--hierarchical" in args:
        parallel = ["--verilate-jobs", str(jobs), "--build-jobs", "1"]
    else:
        parallel = ["-j", str(jobs)]
    command = [VERILATOR, "--binary", "--timing", "--assert", "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "--x-assign", "unique",
               "--x-initial", "unique", "--top-module", spec["top"],
               "-Mdir", outdir, "-o", "sim"] + parallel + ["-CFLAGS", "-O1"] + args
    if COVERAGE:
        command += ["--coverage-line", "--coverage-user"]
    log = os.path.join(BUILD, "logs", f"build_{name}.log")
    # A failed build is tried once more from an empty folder, and its log keeps both runs
    for attempt in range(2):
        if attempt:
            shutil.rmtree(outdir, ignore_errors=True)
            os.makedirs(outdir, exist_ok=True)
        with open(log, "a" if attempt else "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle,
                                    stderr=subprocess.STDOUT)
        if result.returncode == 0:
            break
    return name, result.returncode == 0, log


def run_one(test):
    binary = os.path.join(BUILD, "sim", test["build"], "sim")
    log = os.path.join(BUILD, "logs", f"{test['name']}.log")
    command = [binary, f"+test={test['name']}", "+verilator+rand+reset+2",
               f"+report_dir={os.path.join(BUILD, 'reports')}"]
    command += test["plusargs"]
    if COVERAGE:
        data = os.path.join(BUILD, "coverage", f"{test['name']}.dat")
        command.append(f"+verilator+coverage+file+{data}")
    start = time.time()
    reason = ""
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle,
                                    stderr=subprocess.STDOUT,
                                    timeout=test["timeout"])
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = None
        reason = f"wall-clock time-out after {test['timeout']} s"
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = (code == 0 and f"TEST PASS {test['name']}" in text
              and "TEST FAIL" not in text and "%Error" not in text)
    if not passed and not reason:
        match = re.search(r"TEST FAIL.*", text)
        error = re.search(r"%Error.*", text)
        if match:
            reason = match.group(0)
        elif error:
            reason = error.group(0)
        elif code != 0:
            reason = f"exit code {code}"
        else:
            reason = "no TEST PASS line"
    measures = re.findall(r"^MEASURE .*$", text, re.MULTILINE)
    return test, passed, reason, time.time() - start, measures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="test name patterns")
    parser.add_argument("--jobs", type=int, default=max(1, os.cpu_count() // 2))
    options = parser.parse_args()

    builds = parse_builds()
    tests = parse_tests(builds)
    if options.patterns:
        tests = [t for t in tests
                 if any(fnmatch.fnmatch(t["name"], p) for p in options.patterns)]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    os.makedirs(os.path.join(BUILD, "logs"), exist_ok=True)
    os.makedirs(os.path.join(BUILD, "reports"), exist_ok=True)
    os.makedirs(os.path.join(BUILD, "coverage"), exist_ok=True)

    needed = sorted({t["build"] for t in tests})
    broken = set()
    parallel_builds = max(1, min(len(needed), options.jobs))
    per_build_jobs = max(1, (os.cpu_count() or 2) // parallel_builds)
    with concurrent.futures.ThreadPoolExecutor(parallel_builds) as pool:
        futures = [pool.submit(build_one, name, builds[name], per_build_jobs)
                   for name in needed]
        for future in futures:
            name, ok, log = future.result()
            print(f"build {name}: {'ok' if ok else 'FAILED, see ' + log}")
            if not ok:
                broken.add(name)

    passed = failed = known = 0
    measures = []
    runnable = [t for t in tests if t["build"] not in broken]
    for test in tests:
        if test["build"] in broken:
            print(f"FAIL  {test['name']}: build {test['build']} failed")
            failed += 1
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for test, ok, reason, seconds, found in pool.map(run_one, runnable):
            measures += found
            if ok:
                passed += 1
                note = " (listed as a known issue, now passing)" if test["xfail"] else ""
                print(f"PASS  {test['name']} {seconds:.0f}s{note}")
            elif test["xfail"]:
                known += 1
                print(f"KNOWN {test['name']}: {reason}")
            else:
                failed += 1
                print(f"FAIL  {test['name']}: {reason}")

    with open(os.path.join(BUILD, "reports", "measures.txt"), "w") as handle:
        handle.write("\n".join(measures) + "\n")
    for line in measures:
        print(line)
    if known:
        print(f"{known} known-issue tests still fail (see the README)")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
