#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit with shuf and append them to mutants.tsv."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
DRAWS = os.path.join(ROOT, "dv", "mutants", "draws.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order from a row-dependent start
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (" & ", " | "), (" | ", " & "), ("<=", "<"), (">=", ">"),
    (" < ", " <= "), (" > ", " >= "), ("+ 1", "- 1"), ("- 1", "+ 1"),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("~", ""), ("!", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|grant|credit|state|busy|free|"
                     r"sink|head|tail|req|win|init|pref|sel)\b|\?")


def candidate(text):
    body = text.split("//", 1)[0].strip()
    if not body or "unused" in body or body.startswith(("input", "output", "logic", "localparam",
                                    "parameter", "typedef", "module", "end",
                                    "assert", "assume", "cover", "`", "import",
                                    "function", "return", "genvar", "for")):
        return False
    return mutate(text, 0) is not None


NONBLOCKING = re.compile(r"^\s*(?:(?:if\s*\(.*\)|else)\s+)?[\w.\[\]:]+\s*<=")


def mutate(text, start):
    body, _, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        position = body.find(old)
        # The assignment arrow of a nonblocking assignment is not a compare
        match = NONBLOCKING.match(body)
        if old == "<=" and match and position == match.end() - 2:
            position = body.find(old, position + 2)
        # A logical not must not eat the first half of an inequality
        while old == "!" and position >= 0 and body[position + 1:position + 2] == "=":
            position = body.find(old, position + 1)
        if position >= 0:
            changed = body[:position] + new + body[position + len(old):]
            return changed + ("//" + comment if comment else "")
    return None


def assertion_start(lines):
    for number, text in enumerate(lines):
        if "ASSERTIONS" in text:
            return number
    return len(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("files", nargs="+")
    parser.add_argument("--seed", help="shuf seed, the unit name when not given")
    options = parser.parse_args()
    seed = options.seed or options.unit

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle][1:]
    # A row's line may have moved since its draw, so its text marks it taken too
    taken = {(row[2], row[3]) for row in rows}
    taken_text = {(row[2], row[5]) for row in rows}

    control, data = [], []
    for path in options.files:
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        # A line whose text repeats in its file cannot be followed when lines move
        counts = {}
        for text in lines:
            counts[text.strip()] = counts.get(text.strip(), 0) + 1
        for number, text in enumerate(lines[:assertion_start(lines)], 1):
            if candidate(text) and counts[text.strip()] == 1 and (path, str(number)) not in taken \
                    and (path, text.strip()) not in taken_text:
                (control if CONTROL.search(text) else data).append(f"{path}:{number}")

    def draw(pool, count):
        if count <= 0 or not pool:
            return []
        with tempfile.TemporaryDirectory() as folder:
            pool_file = os.path.join(folder, "pool")
            source_file = os.path.join(folder, "source")
            with open(pool_file, "w") as handle:
                handle.write("\n".join(pool) + "\n")
            with open(source_file, "wb") as handle:
                handle.write(hashlib.sha256(seed.encode()).digest() * 4096)
            result = subprocess.run(
                ["shuf", "-n", str(count), f"--random-source={source_file}", pool_file],
                capture_output=True, check=True)
        return result.stdout.decode().split()

    half = (options.count + 1) // 2
    picked = draw(control, half) + draw(data, options.count - half)
    if len(picked) < options.count:
        picked += draw([c for c in control if c not in picked], options.count - len(picked))

    # Rows that left the table keep their numbers retired
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    first_id = next_id
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("\t".join(COLUMNS) + "\n")
        for entry in picked:
            path, number = entry.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as source:
                text = source.read().split("\n")[int(number) - 1]
            kind = "control" if CONTROL.search(text) else "data"
            new = mutate(text, next_id)
            if new is None:
                continue
            handle.write("\t".join([f"M{next_id:02d}", options.unit, path, number, kind,
                                    text.strip(), new.strip(), options.test]) + "\n")
            next_id += 1

    # Every draw is logged with its seed so that it can be repeated
    with open(DRAWS, "a") as handle:
        drawn = f"M{first_id:02d} to M{next_id - 1:02d}" if next_id > first_id else "none"
        handle.write("\t".join([seed, options.unit, str(options.count), options.test,
                                 " ".join(options.files), drawn]) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
