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
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("SR_BUILD_DIR", os.path.join(ROOT, "build"))
VERILATOR = os.environ.get("VERILATOR", "verilator")
COVERAGE = os.environ.get("SR_COVERAGE") == "1"
# C++ optimization level that overrides every build's own, e.g. -O0 for the mutant rows
OPT_LEVEL = os.environ.get("SR_OPT", "")
DEFAULT_TIMEOUT = 900
DURATIONS = os.path.join(ROOT, "dv", "tests", "durations.txt")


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
        xfail = None
        timeout = DEFAULT_TIMEOUT
        plusargs = []
        for word in rest:
            if word == "xfail" or word.startswith("xfail="):
                # A mark excuses one named check, so a bare one is refused
                xfail = word.split("=", 1)[1] if "=" in word else ""
                if not re.fullmatch(r"\w+", xfail):
                    sys.exit(f"{path}:{number}: a mark names the one check it excuses, as xfail=<check>")
            elif word.startswith("timeout="):
                timeout = int(word.split("=", 1)[1])
            else:
                plusargs.append(word)
        tests.append({"name": name, "build": build, "plusargs": plusargs,
                      "xfail": xfail, "timeout": timeout})
    return tests


def source_files(args):
    files = []
    words = iter(args)
    for word in words:
        if word == "-f":
            with open(os.path.join(ROOT, next(words))) as handle:
                files += [line.strip() for line in handle if line.strip()]
        elif word.endswith((".sv", ".v")):
            files.append(word)
    return files


def cover_sources(args):
    """Bind modules of dv/cover whose targets the build's sources define."""
    defined = set()
    for path in source_files(args):
        with open(os.path.join(ROOT, path)) as handle:
            defined.update(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.MULTILINE))
    chosen = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "cover", "*.sv"))):
        with open(path) as handle:
            targets = re.findall(r"^bind\s+(\w+)", handle.read(), re.MULTILINE)
        if targets and set(targets) <= defined:
            chosen.append(os.path.relpath(path, ROOT))
    return chosen


def run_counted(command, log, mode, timeout=None):
    """Run a command into a log and return its exit code (None on a time-out) and CPU seconds,
    its children's included."""
    timed_out = []
    with open(log, mode) as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)

        def expire():
            timed_out.append(True)
            process.kill()

        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
    code = None if timed_out else process.returncode
    return code, usage.ru_utime + usage.ru_stime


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
    # Verilator joins the C++ into one file per build job, and that one file of a mesh or
    # label bench takes over 2 GB to compile. Four files at least take 40 to 60% less memory
    # for the same CPU time, so that the gates of CI fit in memory side by side.
    parallel += ["--output-groups", str(max(4, jobs))]
    command = [VERILATOR, "--binary", "--timing", "--assert", "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "--x-assign", "unique",
               "--x-initial", "unique", "--top-module", spec["top"],
               "-Mdir", outdir, "-o", "sim"] + parallel + ["-CFLAGS", "-O1"] + args
    # The compiler takes the last -O it is given, so a level in the build's options or in
    # SR_OPT wins over the default
    if OPT_LEVEL:
        command += ["-CFLAGS", OPT_LEVEL]
    if COVERAGE:
        command += ["--coverage-line", "--coverage-user"] + cover_sources(spec["args"])
    log = os.path.join(BUILD, "logs", f"build_{name}.log")
    start = time.time()
    cpu = 0.0
    # A failed build is tried once more from an empty folder, and its log keeps both runs
    for attempt in range(2):
        if attempt:
            shutil.rmtree(outdir, ignore_errors=True)
            os.makedirs(outdir, exist_ok=True)
        code, seconds = run_counted(command, log, "a" if attempt else "w")
        cpu += seconds
        if code == 0:
            break
    return name, code == 0, log, time.time() - start, cpu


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
    code, cpu = run_counted(command, log, "w", test["timeout"])
    with open(log, errors="replace") as handle:
        text = handle.read()
    status, reason = judge(test, code, text)
    # The verdict beside the log, so the coverage report excuses no more than the runner
    with open(os.path.join(BUILD, "logs", f"{test['name']}.verdict"), "w") as handle:
        handle.write(f"{status}\n")
    measures = re.findall(r"^MEASURE .*$", text, re.MULTILINE)
    return test, status, reason, time.time() - start, cpu, measures


# Lines by which a testbench or the simulator reports a failure
FAILURE_LINE = re.compile(r"TEST FAIL|CHECK FAILED|%Error|%Fatal")
# A named check puts its name in brackets at the head of its reason
NAMED_FAIL = re.compile(r"^TEST FAIL \S+: (?:seed \d+ )?cycle \d+:? \[(\w+)\] ")
# What Verilator prints for the testbench's own $fatal after its TEST FAIL line
FATAL_ECHO = re.compile(r"^(?:\[\d+\] )?%Fatal: \S+: Assertion failed in ")
STOP_ECHO = re.compile(r"^%Error: \S+: Verilog \$stop$")
FATAL_EXIT = 1


def check_of(line):
    match = NAMED_FAIL.match(line)
    return match.group(1) if match else None


def judge(test, code, text):
    """PASS, KNOWN or FAIL with its reason. A marked test counts as KNOWN only when it ran to
    its own $fatal and every failure it reported is the one named check of its mark."""
    if code is None:
        return "FAIL", f"wall-clock time-out after {test['timeout']} s"
    lines = text.splitlines()
    failures = [(index, line) for index, line in enumerate(lines) if FAILURE_LINE.search(line)]
    if code == 0 and f"TEST PASS {test['name']}" in text and not failures:
        return "PASS", ""

    if failures:
        reason = failures[0][1].strip()
    elif code != 0:
        reason = f"exit code {code}"
    else:
        reason = "no TEST PASS line"
    if not test["xfail"]:
        return "FAIL", reason

    # The named failure must be the first and only report, followed by nothing but the
    # simulator's echo of the testbench's $fatal
    mark = test["xfail"]
    excused = f"{reason} (the mark excuses only [{mark}])"
    named = [index for index, line in failures if check_of(line) == mark]
    if not named:
        return "FAIL", excused
    if code != FATAL_EXIT:
        return "FAIL", f"{reason}, then exit code {code}"
    first = named[0]
    echoes = failures[1:]
    if failures[0][0] != first or not echoes or echoes[0][0] != first + 1 or not FATAL_ECHO.match(echoes[0][1]):
        return "FAIL", excused
    for index, line in echoes[1:]:
        if not STOP_ECHO.match(line):
            return "FAIL", f"{line.strip()} (after the named failure [{mark}])"
    return "KNOWN", lines[first].strip()


def cycles_of(test):
    for word in test["plusargs"]:
        if word.startswith("+cycles="):
            return int(word.split("=", 1)[1])
    return 0


def read_durations(path):
    table = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    table[words[0]] = float(words[1])
    return table


def last_durations():
    """Wall times of the last run in this build folder, else of the committed table, used to
    start the longest builds and tests first. Build times are keyed build:<name>."""
    table = read_durations(DURATIONS)
    table.update(read_durations(os.path.join(BUILD, "reports", "durations.txt")))
    return table


def log_durations(path):
    """Wall times from the printed lines of a runner's log, for a run that did not end."""
    table = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            build = re.match(r"build (\S+): ok (\d+)s,", line)
            test = re.match(r"(?:PASS|KNOWN|FAIL) +(\S+?):? .*?(\d+)s(?:,|$)", line.rstrip())
            if build:
                table[f"build:{build.group(1)}"] = float(build.group(2))
            elif test and "build " not in line:
                table[test.group(1)] = float(test.group(2))
    return table


def save_durations(durations):
    with open(DURATIONS, "w") as handle:
        handle.write("# Wall seconds of builds and tests, written by dv/run_tests.py --save-durations\n"
                     "# or --durations-from. The runner starts the longest first from these when its\n"
                     "# build folder holds no run of its own.\n")
        for name, seconds in sorted(durations.items()):
            handle.write(f"{name} {seconds:.0f}\n")


def main():
    cores = os.cpu_count() or 2
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="test name patterns")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("SR_JOBS", cores)),
                        help="tests at once, and the cores the builds share (default: all cores)")
    parser.add_argument("--save-durations", action="store_true",
                        help="also write this run's wall times to dv/tests/durations.txt")
    parser.add_argument("--durations-from", metavar="LOG",
                        help="write dv/tests/durations.txt from the lines of a runner's log and run nothing")
    options = parser.parse_args()
    if options.durations_from:
        table = log_durations(options.durations_from)
        if not table:
            print(f"no build or test times in {options.durations_from}")
            return 1
        save_durations(table)
        print(f"{len(table)} wall times written to {os.path.relpath(DURATIONS, ROOT)}")
        return 0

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
    # Data of an earlier run would pass for this run's in the report, so it goes in every run
    for name in {t["name"] for t in tests}:
        stale = os.path.join(BUILD, "coverage", f"{name}.dat")
        if os.path.exists(stale):
            os.remove(stale)

    # Mesh tests first, then longest first by the last run's wall times, and by cycle budget
    # where no time is known
    durations = last_durations()

    def weight(test):
        hierarchical = "--hierarchical" in builds[test["build"]]["args"]
        return (hierarchical, durations.get(test["name"], 0.0), cycles_of(test))

    tests.sort(key=weight, reverse=True)

    # A build whose own time and longest test end last starts first
    finish = {}
    for test in tests:
        build = test["build"]
        hierarchical = "--hierarchical" in builds[build]["args"]
        length = durations.get(f"build:{build}", 0.0) + durations.get(test["name"], 0.0)
        finish[build] = max(finish.get(build, (hierarchical, 0.0)), (hierarchical, length))
    needed = []
    for test in tests:
        if test["build"] not in needed:
            needed.append(test["build"])
    needed.sort(key=lambda name: finish[name], reverse=True)

    # Tests start as soon as their own build is done, so unit tests run while the mesh builds
    jobs = max(1, options.jobs)
    parallel_builds = max(1, min(len(needed), jobs, 3))
    per_build_jobs = max(1, jobs // parallel_builds)
    passed = failed = known = 0
    measures = []
    seconds_of = {}
    cpu_total = 0.0
    started = time.time()
    # Tests whose build is done wait in one queue, and a free job takes the longest of them,
    # so a mesh test is not held behind the unit tests of a build that finished earlier
    ready = []
    running = 0
    with concurrent.futures.ThreadPoolExecutor(parallel_builds) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(jobs) as test_pool:
        pending = {build_pool.submit(build_one, name, builds[name], per_build_jobs)
                   for name in needed}
        while pending or ready:
            while ready and running < jobs:
                ready.sort(key=weight)
                pending.add(test_pool.submit(run_one, ready.pop()))
                running += 1
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if len(result) == 5:
                    name, ok, log, seconds, cpu = result
                    cpu_total += cpu
                    if ok:
                        seconds_of[f"build:{name}"] = seconds
                    print(f"build {name}: {'ok' if ok else 'FAILED, see ' + log} "
                          f"{seconds:.0f}s, {cpu:.0f}s CPU", flush=True)
                    for test in tests:
                        if test["build"] != name:
                            continue
                        if ok:
                            ready.append(test)
                        else:
                            print(f"FAIL  {test['name']}: build {name} failed", flush=True)
                            failed += 1
                    continue
                running -= 1
                test, status, reason, seconds, cpu, found = result
                cpu_total += cpu
                seconds_of[test["name"]] = seconds
                if status == "PASS":
                    passed += 1
                    measures += found
                    note = " (listed as a known issue, now passing)" if test["xfail"] else ""
                    print(f"PASS  {test['name']} {seconds:.0f}s, {cpu:.0f}s CPU{note}", flush=True)
                elif status == "KNOWN":
                    known += 1
                    measures += found
                    print(f"KNOWN {test['name']}: {reason} {seconds:.0f}s, {cpu:.0f}s CPU", flush=True)
                else:
                    # Figures of a run that failed are not stated, its log keeps them
                    failed += 1
                    print(f"FAIL  {test['name']}: {reason} {seconds:.0f}s", flush=True)

    durations.update(seconds_of)
    with open(os.path.join(BUILD, "reports", "durations.txt"), "w") as handle:
        for name, seconds in sorted(durations.items()):
            handle.write(f"{name} {seconds:.1f}\n")
    if options.save_durations:
        save_durations(durations)
    with open(os.path.join(BUILD, "reports", "measures.txt"), "w") as handle:
        handle.write("\n".join(measures) + "\n")
    measures.sort()
    for line in measures:
        print(line)
    print(f"wall time {time.time() - started:.0f}s, {cpu_total:.0f}s CPU, "
          f"{jobs} jobs on {cores} cores")
    if known:
        print(f"{known} known-issue tests failed only their named check (see the README)")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
