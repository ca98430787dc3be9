#!/usr/bin/env python3
"""Runs mutant rows: each on its own copy of rtl/, against its named test.

A row is killed only when its test fails (mismatch, assertion or the
testbench's cycle watchdog). A copy that does not build, a wall-clock
time-out, a line that is no longer in the file (found by its text and the
lines around it) or a test listed as a known
issue is reported apart and is never a kill. With --record the status column of the table is updated.
"""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.rst"
KNOWN_ISSUES = ROOT / "dv/known_issues.txt"
WORK = ROOT / "build/mutants"
LINKED = ["Makefile", "mk", "tools", "dv", "lint", "syn"]
OUTCOME = {"fail": "killed", "pass": "survived", "nobuild": "no build", "timeout": "time-out"}
ROW = re.compile(
    r"^   \* - (M\d+)\n     - (\S+)\n     - (\S+)\n     - (\d+)\n     - ``(.*)``\n"
    r"     - ``(.*)``\n     - ``(.*)``\n     - ``(.*)``\n     - (\S+)\n     - (.*)$", re.MULTILINE)
FIELDS = ("id", "unit", "file", "line", "old", "new", "before", "after", "test", "status")
START = "(start)"
END = "(end)"


WAIVED = "survived, waived"
KNOWN = "survived, known"
EQUIVALENT = "equivalent"


def rows():
    return [dict(zip(FIELDS, match)) for match in ROW.findall(TABLE.read_text())]


def context(lines, number):
    """The nearest non-blank lines above and below line index number, stripped."""
    above = next((lines[index].strip() for index in range(number - 1, -1, -1)
                  if lines[index].strip()), START)
    below = next((lines[index].strip() for index in range(number + 1, len(lines))
                  if lines[index].strip()), END)
    return above, below


def find(row, lines):
    """Index of the row's line: its text and both neighbours must match.

    The recorded line number only breaks a tie, so a row whose code moved
    still finds it, and a row never lands on another line with the same text.
    """
    places = [index for index, text in enumerate(lines)
              if text.strip() == row["old"] and context(lines, index) == (row["before"], row["after"])]
    number = int(row["line"]) - 1
    if number in places:
        return number
    return places[0] if len(places) == 1 else None


def apply(row, tree):
    """Writes the mutated copy; False when the anchored line is gone or not unique."""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = find(row, lines)
    if number is None:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def known_failing():
    names = set()
    for line in KNOWN_ISSUES.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            names.add(words[0])
    return names


def run(row, wall, make_jobs):
    # A test that fails without the fault cannot judge it
    if row["test"] in known_failing():
        return row, "test known to fail"
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    for name in LINKED:
        (tree / name).symlink_to(ROOT / name)
    if not apply(row, tree):
        return row, "line gone"
    subprocess.run(
        ["make", "--no-print-directory", f"-j{make_jobs}", "-C", str(tree), f"TEST_WALL={wall}",
         f"build/{row['test']}/status"],
        stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    status_file = tree / "build" / row["test"] / "status"
    status = status_file.read_text().strip() if status_file.exists() else "nobuild"
    return row, OUTCOME.get(status, "no build")


def record(results):
    text = TABLE.read_text()
    for row, outcome in results:
        pattern = re.compile(rf"(^   \* - {row['id']}\n(?:     - .*\n){{8}}     - )(.*)$", re.MULTILINE)
        text = pattern.sub(lambda match: match.group(1) + outcome, text)
    TABLE.write_text(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", help="only rows whose test is in this list")
    parser.add_argument("--ids", help="only these rows, such as M001,M003")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--wall", type=int, default=300, help="wall-clock limit of one test")
    parser.add_argument("--record", action="store_true", help="write outcomes to the table")
    arguments = parser.parse_args()

    chosen = rows()
    if arguments.tests is not None:
        allowed = set(arguments.tests.split())
        chosen = [row for row in chosen if row["test"] in allowed]
    if arguments.ids:
        allowed = set(arguments.ids.split(","))
        chosen = [row for row in chosen if row["id"] in allowed]
    if not chosen:
        print("no mutant rows to run")
        return 1

    # Cores left over when there are fewer rows than jobs go to each row's build
    make_jobs = max(1, arguments.jobs // min(arguments.jobs, len(chosen)))
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        results = list(pool.map(lambda row: run(row, arguments.wall, make_jobs), chosen))

    # A waived row, one listed as a known issue, or one proved equivalent by
    # prove.py is expected to survive and keeps its status in the table
    judged = []
    for row, outcome in results:
        if row["status"].startswith((WAIVED, KNOWN, EQUIVALENT)) and outcome == "survived":
            outcome = row["status"]
        judged.append((row, outcome))
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}: {outcome}")
    killed = sum(outcome == "killed" for _, outcome in judged)
    waived = sum(outcome.startswith(WAIVED) for _, outcome in judged)
    known = sum(outcome.startswith(KNOWN) for _, outcome in judged)
    equivalent = sum(outcome.startswith(EQUIVALENT) for _, outcome in judged)
    expected = killed + waived + known + equivalent
    print(f"{killed} killed, {waived} waived, {known} known, {equivalent} equivalent, "
          f"{len(judged) - expected} not killed")
    if arguments.record:
        record(judged)
    return 0 if expected == len(judged) else 1


if __name__ == "__main__":
    sys.exit(main())
