#!/usr/bin/env python3
"""Line, branch and cover-point figures of a merged Verilator coverage run."""

import argparse
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

PROCEDURAL = re.compile(r"^\s*(always|initial)\b", re.MULTILINE)
COVER_LABEL = re.compile(r"(\w+)\s*:\s*cover\s+property\b")
KNOWN_LINE = re.compile(r"^([A-Za-z0-9_.]+) \| ([A-Za-z0-9_]+) \| (.*\S.*)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_lines(path):
    """Per source file, the count of each line, from the lcov file."""
    lines = defaultdict(dict)
    source = None
    try:
        text = Path(path).read_text()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for number, row in enumerate(text.splitlines(), 1):
        key, _, value = row.partition(":")
        if key in ("TN", "BRDA", "BRF", "BRH", "LF", "LH", "FNF", "FNH") or row == "":
            continue
        if key == "SF":
            source = value
        elif row == "end_of_record":
            source = None
        elif key == "DA" and source:
            line, count = value.split(",")[:2]
            lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
        else:
            fail(f"{path}:{number}: line not understood: {row}")
    return lines


def read_points(path):
    """Branch points per source file and cover-property counts, from the data.

    The lcov file repeats a branch on every line of its arm, so branches are
    counted here, one per arm whatever the instance or parameters.
    """
    branches = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    try:
        text = Path(path).read_text(errors="replace")
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for row in text.splitlines():
        if not row.startswith("C '"):
            continue
        body, _, count = row[3:].rpartition("' ")
        fields = dict(part.split("\x02", 1) for part in body.split("\x01") if "\x02" in part)
        if fields.get("t") == "branch":
            point = (int(fields["l"]), fields["n"], fields["o"], fields.get("S", ""))
            branches[fields["f"]][point] += int(count)
        elif fields.get("t") == "user":
            covers[(fields["f"], fields["o"])] += int(count)
    return branches, covers


def read_known(path):
    """Reason per coverage name (coverage.lines, cover.POINT) among the known issues.

    Every line must read TEST | CHECK | REASON. A figure or a cover point can
    fail in one way only, so a coverage name takes the check "missed".
    """
    known = {}
    try:
        text = Path(path).read_text()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for number, row in enumerate(text.splitlines(), 1):
        if not row.strip() or row.startswith("#"):
            continue
        match = KNOWN_LINE.match(row)
        if not match:
            fail(f"{path}:{number}: needs TEST | CHECK | REASON")
        name, check, reason = match.groups()
        if "." not in name:
            continue
        if check != "missed":
            fail(f"{path}:{number}: {name} takes the check missed, not {check}")
        known[name] = reason
    return known


def read_exclusions(path):
    """(file, line) -> parts left out, from entries FILE | TEXT | PART | REASON.

    TEXT must be on exactly one line, or is "ANCHOR >> TEXT" for the first line
    holding TEXT after the one line holding ANCHOR. PART is "line" for the line
    and every branch on it, or the name of one branch arm on it (else,
    cond_then, ...).
    """
    excluded = defaultdict(set)
    for number, row in enumerate(Path(path).read_text().splitlines(), 1):
        if not row.strip() or row.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in row.split(" | ")]
        if len(fields) != 4 or not all(fields):
            fail(f"{path}:{number}: needs FILE | TEXT | PART | REASON")
        source, wanted, part, _ = fields
        try:
            text = Path(source).read_text().splitlines()
        except OSError:
            fail(f"{path}:{number}: no file {source}")
        anchor, _, after = wanted.partition(" >> ")
        found = [index for index, line in enumerate(text) if anchor in line]
        if len(found) != 1:
            fail(f"{path}:{number}: '{anchor}' is on {len(found)} lines of {source}, not one")
        line = found[0]
        if after:
            following = [index for index, row in enumerate(text) if index > line and after in row]
            if not following:
                fail(f"{path}:{number}: no '{after}' after '{anchor}' in {source}")
            line = following[0]
        excluded[(source, line + 1)].add(part)
    return excluded


def verdict(name, met, text, known, known_file):
    """Prints one outcome; a miss fails unless it is a known issue."""
    if met:
        print(f"PASS   {text}")
        if name in known:
            print(f"FIXED  {name} is met now, take it off {known_file}")
        return 0
    if name in known:
        print(f"KNOWN  {text}, {known[name]}")
        return 0
    print(f"FAIL   {text}")
    return 1


def percent(hit, total):
    """Rounded down, so that a figure under a target never prints as the target."""
    return math.floor(1000.0 * hit / total) / 10.0 if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--missed", required=True, help="file for the uncovered lines and branches")
    parser.add_argument("--cover-sources", nargs="+", required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    arguments = parser.parse_args()

    lines = read_lines(arguments.info)
    branches, points = read_points(arguments.data)
    known = read_known(arguments.known)
    excluded = read_exclusions(arguments.exclusions)
    for source, _ in excluded:
        if source not in arguments.rtl:
            fail(f"exclusion in {source}, which is not in the RTL lists")

    # Lines and branches per file
    status = 0
    missed = []
    excluded_hit = set()
    totals = [0, 0, 0, 0]
    print(f"{'RTL file':30} {'lines':>18} {'branches':>18}")
    for source in arguments.rtl:
        if source not in lines:
            if PROCEDURAL.search(Path(source).read_text()):
                print(f"{source:30} no coverage data: no test builds it")
                status = 1
            else:
                print(f"{source:30} no procedural code, so nothing to count")
            continue
        line_hits = [0, 0]
        branch_hits = [0, 0]
        entries = [(line, "line", count, line_hits) for line, count in lines[source].items()]
        entries += [(line, name, count, branch_hits)
                    for (line, _, name, _), count in branches[source].items()]
        for line, name, count, hits in sorted(entries, key=lambda entry: entry[:2]):
            if excluded.get((source, line), set()) & {"line", name}:
                if count:
                    excluded_hit.add((source, line))
                continue
            hits[1] += 1
            hits[0] += count > 0
            if not count:
                missed.append(f"{source}:{line}: {'line' if name == 'line' else 'branch ' + name}")
        for index, value in enumerate(line_hits + branch_hits):
            totals[index] += value
        print(f"{source:30} {line_hits[0]:>5}/{line_hits[1]:<5} {percent(*line_hits):5.1f}%"
              f" {branch_hits[0]:>5}/{branch_hits[1]:<5} {percent(*branch_hits):5.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':30} {totals[0]:>5}/{totals[1]:<5} {line_total:5.1f}%"
          f" {totals[2]:>5}/{totals[3]:<5} {branch_total:5.1f}%")
    Path(arguments.missed).write_text("".join(f"{entry}\n" for entry in missed))
    print(f"{sum(len(parts) for parts in excluded.values())} exclusions with a reason in {arguments.exclusions}, "
          f"uncovered lines and branches in {arguments.missed}")
    for source, line in sorted(excluded_hit):
        print(f"NOTE   excluded line {source}:{line} was reached by a test")

    # Cover points named in the checkers
    print()
    print("Cover points")
    for source in arguments.cover_sources:
        for label in COVER_LABEL.findall(Path(source).read_text()):
            count = points.get((source, label))
            if count is None:
                print(f"FAIL   {label}: no data, the checker is not in the models")
                status = 1
                continue
            status |= verdict(f"cover.{label}", count > 0, f"{label}: reached {count} times", known,
                              arguments.known)

    # Targets
    print()
    for kind, figure in (("lines", line_total), ("branches", branch_total)):
        status |= verdict(f"coverage.{kind}", figure >= arguments.target,
                          f"{kind}: {figure:.1f}% against {arguments.target:.0f}%", known,
                          arguments.known)
    return status


if __name__ == "__main__":
    sys.exit(main())
