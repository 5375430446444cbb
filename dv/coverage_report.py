#!/usr/bin/env python3
"""Merge the Verilator coverage files of a test run and report line and branch coverage of rtl/."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import parse_builds, parse_tests  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("SR_BUILD_DIR", os.path.join(ROOT, "build"))
TARGET = 90.0
DATA_HEADER = "# SystemC::Coverage-3"
EXCLUSIONS = os.path.join(ROOT, "dv", "cover", "exclusions.tsv")
EXCLUSION_CLASSES = ("unreachable", "simulation-only")

# COVER POINTS OF THE TEST PLAN
# Bind module of dv/cover and the labels of its cover statements. Every point must appear in
# the merged data and be hit at least once.
COVER_POINTS = {
    "sr_cover_route": [
        "RouteLdHop", "RouteHdHop", "RouteDeroutePlus", "RouteDerouteMinus", "RouteTurnBack",
        "RouteEscapeFirst", "RouteEscapeSecond", "RouteDetour", "RouteDetourReturn",
        "RouteHold4d", "RouteSink",
    ],
    "sr_cover_reconfig": [
        "KindRouteFail", "KindCut", "KindUnconfirmed", "KindTruncation", "KindEpochChange",
        "PhaseIdle", "PhaseLabeling", "PhaseDraining",
        "IdleToLabeling", "LabelingToDraining", "DrainingToIdle", "DrainingToLabeling",
        "RestartWhileLabeling",
    ],
    "sr_cover_link": [
        "LinkDownHead", "LinkDownBody", "LinkDownTail", "LinkDownSingle", "LinkDownOnWire",
    ],
    "sr_cover_mesh": [
        "HeaderTwoHopsPast", "DeroutedBesideDeadLink", "LinkDownAtCorner", "LinkDownAlongEdge",
        "CornerNodeFails", "AdjacentNodesFail", "OrderedAcrossEpochChange",
    ],
}


class ParseError(Exception):
    pass


def project_path(name):
    if not os.path.isabs(name):
        name = os.path.join(ROOT, name)
    return os.path.relpath(os.path.normpath(name), ROOT)


def is_rtl(path):
    return path.startswith("rtl" + os.sep)


def coverage_tool(*args):
    command = ["verilator_coverage"] + list(args)
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise ParseError(f"{' '.join(command[:3])} ... failed:\n{result.stdout}{result.stderr}")


# COVERAGE DATA

def read_points(path):
    points = []
    with open(path, errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1:
                if line != DATA_HEADER:
                    raise ParseError(f"{path}:1: not a Verilator coverage file: {line!r}")
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ParseError(f"{path}:{number}: unparsed line {line!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, separator, value = item.partition("\x02")
                if not separator or not key:
                    raise ParseError(f"{path}:{number}: unparsed field {item!r}")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise ParseError(f"{path}:{number}: point without field {key!r}")
            if not fields["l"].isdigit():
                raise ParseError(f"{path}:{number}: line number {fields['l']!r}")
            fields["count"] = int(match.group(2))
            fields["path"] = project_path(fields["f"])
            points.append(fields)
    return points


# LCOV LINES

def read_info(path, lines):
    current = None
    branch_records = 0
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            record = raw.rstrip("\n")
            where = f"{path}:{number}"
            if record == "end_of_record":
                if current is None:
                    raise ParseError(f"{where}: end_of_record outside a source record")
                current = None
                continue
            tag, separator, value = record.partition(":")
            if not separator:
                raise ParseError(f"{where}: unparsed line {record!r}")
            fields = value.split(",")
            if tag == "TN":
                continue
            if tag == "SF":
                if current is not None:
                    raise ParseError(f"{where}: SF inside an open source record")
                current = project_path(value)
                branch_records = 0
                continue
            if current is None:
                raise ParseError(f"{where}: {tag} outside a source record")
            if tag == "DA":
                if len(fields) != 2 or not all(f.isdigit() for f in fields):
                    raise ParseError(f"{where}: unparsed DA {value!r}")
                table = lines.setdefault(current, {})
                line, hits = int(fields[0]), int(fields[1])
                table[line] = max(table.get(line, 0), hits)
            elif tag == "BRDA":
                if len(fields) != 4 or not fields[0].isdigit() or not (fields[3].isdigit() or fields[3] == "-"):
                    raise ParseError(f"{where}: unparsed BRDA {value!r}")
                branch_records += 1
            elif tag == "BRF":
                if not value.isdigit() or int(value) != branch_records:
                    raise ParseError(f"{where}: BRF {value!r} against {branch_records} BRDA records")
            elif tag in ("BRH", "LF", "LH"):
                if not value.isdigit():
                    raise ParseError(f"{where}: unparsed {tag} {value!r}")
            else:
                raise ParseError(f"{where}: unknown record {record!r}")
    if current is not None:
        raise ParseError(f"{path}: last source record has no end_of_record")


# EXCLUSIONS

def read_exclusions():
    """Line ranges left out of the figures, each with its class and reason."""
    ranges = []
    if not os.path.exists(EXCLUSIONS):
        raise ParseError(f"{EXCLUSIONS} is missing")
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            if number == 1 or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            where = f"{os.path.relpath(EXCLUSIONS, ROOT)}:{number}"
            if len(fields) != 5 or not fields[1].isdigit() or not fields[2].isdigit():
                raise ParseError(f"{where}: unparsed line {line!r}")
            path, first, last, kind, reason = fields
            if kind not in EXCLUSION_CLASSES or not reason.strip():
                raise ParseError(f"{where}: an exclusion needs a class of {EXCLUSION_CLASSES} and a reason")
            if not os.path.exists(os.path.join(ROOT, path)):
                raise ParseError(f"{where}: no file {path}")
            ranges.append((path, int(first), int(last)))
    return ranges


def excluded(ranges, path, line):
    return any(path == name and first <= line <= last for name, first, last in ranges)


# TEST LIST

def verdict(name):
    path = os.path.join(BUILD, "logs", f"{name}.verdict")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return handle.read().strip()


def test_passed(name):
    return verdict(name) == "PASS"


# A marked test is excused only where the runner judged that it failed its named check alone
def test_known(name):
    return verdict(name) == "KNOWN"


def check_data(data, patterns):
    problems = []
    known = {t["name"]: t["xfail"] for t in parse_tests(parse_builds())}
    tests = list(known)
    if patterns:
        tests = [t for t in tests if any(fnmatch.fnmatch(t, p) for p in patterns)]
    found = {os.path.basename(path)[:-len(".dat")]: path for path in data}
    for name in sorted(set(found) - set(tests)):
        problems.append(f"coverage data of {name}, which is not a selected test")
    # A test that stops on a failure writes no data. For a known issue the figures are taken
    # without it, which can only lower them, and the report names it.
    failed = []
    for name in tests:
        if name not in found:
            ran = os.path.exists(os.path.join(BUILD, "logs", f"{name}.log"))
            if ran and known[name] and test_known(name):
                failed.append(name)
                continue
            note = "" if test_passed(name) or not ran else ", which failed"
            problems.append(f"no coverage data from {name}{note}")

    sources = (glob.glob(os.path.join(ROOT, "rtl", "*.sv")) + glob.glob(os.path.join(ROOT, "rtl", "*.f"))
               + glob.glob(os.path.join(ROOT, "dv", "cover", "*.sv")))
    newest = max(os.path.getmtime(path) for path in sources)
    for name, path in sorted(found.items()):
        if os.path.getmtime(path) < newest:
            problems.append(f"coverage data of {name} is older than rtl/ or dv/cover/")

    for name in sorted(found):
        if name in tests and not test_passed(name):
            if known[name] and test_known(name):
                failed.append(name)
            else:
                problems.append(f"{name} did not pass under coverage")
    return problems, failed


# REPORT

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="test name patterns, as given to run_tests.py")
    parser.add_argument("--annotate", action="store_true",
                        help="also write annotated sources to coverage/annotated in the build folder")
    options = parser.parse_args()

    folder = os.path.join(BUILD, "coverage")
    data = sorted(path for path in glob.glob(os.path.join(folder, "*.dat"))
                  if os.path.basename(path) != "merged.dat")
    if not data:
        print("no coverage data found")
        print("0 passed, 1 failed")
        return 1

    problems, failed = check_data(data, options.patterns)

    merged = os.path.join(folder, "merged.dat")
    line_info = os.path.join(folder, "lines.info")
    branch_info = os.path.join(folder, "branches.info")
    lines = {}
    per_test = {}
    try:
        ranges = read_exclusions()
        # verilator_coverage skips lines it does not know, so every file is read here first
        for path in data:
            name = os.path.basename(path)[:-len(".dat")]
            per_test[name] = [p for p in read_points(path) if p["t"] == "user"]
        coverage_tool("--write", merged, *data)
        coverage_tool("--filter-type", "line", "--write-info", line_info, merged)
        coverage_tool("--filter-type", "branch", "--write-info", branch_info, merged)
        read_info(line_info, lines)
        read_info(branch_info, lines)
        points = read_points(merged)
        if options.annotate:
            coverage_tool("--annotate", os.path.join(folder, "annotated"), "--annotate-all",
                          "--annotate-min", "1", merged)
    except (ParseError, OSError, UnicodeDecodeError) as error:
        print(f"coverage data cannot be read: {error}")
        print("0 passed, 1 failed")
        return 1

    # A branch is one arm in the source, taken when any instance or parameter set took it
    arms = {}
    cover_points = {}
    for point in points:
        key = (point["path"], point["l"], point.get("n", ""), point.get("o", ""))
        if point["t"] == "branch":
            if is_rtl(point["path"]) and not excluded(ranges, point["path"], int(point["l"])):
                arms[key] = arms.get(key, 0) + point["count"]
        elif point["t"] == "user":
            cover_points[key] = cover_points.get(key, 0) + point["count"]
        elif point["t"] != "line":
            problems.append(f"unexpected coverage type {point['t']!r} at {point['path']}:{point['l']}")
    branches = {}
    for (path, *_), count in arms.items():
        hits = branches.setdefault(path, [0, 0])
        hits[0] += 1
        hits[1] += count > 0
    covers = {}
    for (path, *_), count in cover_points.items():
        hits = covers.setdefault(path, [0, 0])
        hits[0] += 1
        hits[1] += count > 0

    rtl_lines = {path: {line: count for line, count in table.items()
                        if not excluded(ranges, path, line)}
                 for path, table in lines.items() if is_rtl(path)}
    if ranges:
        print(f"{len(ranges)} line ranges excluded, see {os.path.relpath(EXCLUSIONS, ROOT)}")
    if not rtl_lines:
        print("no rtl/ source in the coverage data")
        print("0 passed, 1 failed")
        return 1

    total = [0, 0, 0, 0]
    print(f"{'file':32} {'lines':>20} {'branches':>20}")
    for path in sorted(set(rtl_lines) | set(branches)):
        table = rtl_lines.get(path, {})
        found = len(table)
        hit = sum(1 for count in table.values() if count > 0)
        branch_found, branch_hit = branches.get(path, [0, 0])
        total[0] += found
        total[1] += hit
        total[2] += branch_found
        total[3] += branch_hit
        short = percent(hit, found) < TARGET or percent(branch_hit, branch_found) < TARGET
        print(f"{path:32} {hit:6} / {found:<5} {percent(hit, found):5.1f}%"
              f" {branch_hit:6} / {branch_found:<5} {percent(branch_hit, branch_found):5.1f}%"
              f"{'  below target' if short else ''}")
        if short:
            problems.append(f"{path} below {TARGET:.0f}% in lines or branches")
    print(f"{'total':32} {total[1]:6} / {total[0]:<5} {percent(total[1], total[0]):5.1f}%"
          f" {total[3]:6} / {total[2]:<5} {percent(total[3], total[2]):5.1f}%")

    without = sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, "rtl", "*.sv"))
                     if os.path.relpath(path, ROOT) not in rtl_lines)
    if without:
        print("no coverage points in: " + ", ".join(without))
    for path in without:
        with open(os.path.join(ROOT, path)) as handle:
            if re.search(r"^\s*always(_ff|_comb|_latch)?\b", handle.read(), re.MULTILINE):
                problems.append(f"{path} has procedural blocks but no coverage data")

    print(f"user cover points outside dv/cover: {sum(f for p, (f, _) in covers.items() if not p.startswith('dv/cover/'))}")
    for path, (found, hit) in sorted(covers.items()):
        if not path.startswith("dv/cover/"):
            print(f"  {path}: {hit} of {found}")

    # Test plan points, summed over instances and builds
    mesh_tests = {t["name"] for t in parse_tests(parse_builds())
                  if "--hierarchical" in parse_builds()[t["build"]]["args"]}
    plan = {}
    for name, test_points in per_test.items():
        for point in test_points:
            # A parameterized module carries its parameter set after a double underscore
            module = point.get("page", "").partition("/")[2].split("__")[0]
            key = (module, point.get("o", ""))
            entry = plan.setdefault(key, [0, set(), set()])
            entry[0] += point["count"]
            if point["count"]:
                entry[1].add(name)
                if name in mesh_tests:
                    entry[2].add(name)
    listed = {(module, label) for module, labels in COVER_POINTS.items() for label in labels}
    print(f"{'cover point':44} {'hits':>12} {'tests':>6} {'mesh':>5}")
    plan_hit = 0
    for module, labels in COVER_POINTS.items():
        for label in labels:
            name = f"{module}.{label}"
            if (module, label) not in plan:
                print(f"{name:44} {'missing':>12}")
                problems.append(f"cover point {name} is not in the data")
                continue
            count, hit_by, mesh_by = plan[(module, label)]
            print(f"{name:44} {count:12} {len(hit_by):6} {len(mesh_by):5}")
            if count:
                plan_hit += 1
            else:
                problems.append(f"cover point {name} never hit")
    for module, label in sorted(set(plan) - listed):
        if module.startswith("sr_cover_"):
            problems.append(f"cover point {module}.{label} is not in the report's list")
    print(f"MEASURE cover points {plan_hit} of {len(listed)} hit")

    print(f"{len(data)} coverage files merged")
    if failed:
        print("known-issue tests that did not pass, merged where they left data: " + " ".join(failed))
    for problem in problems:
        print(f"ERROR {problem}")

    line_pct = percent(total[1], total[0])
    branch_pct = percent(total[3], total[2])
    print(f"MEASURE coverage lines {line_pct:.1f}% branches {branch_pct:.1f}% (target {TARGET:.0f}%)")
    ok = line_pct >= TARGET and branch_pct >= TARGET and not problems
    print(f"{int(ok)} passed, {int(not ok)} failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
