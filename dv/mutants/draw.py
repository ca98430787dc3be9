#!/usr/bin/env python3
"""Draws mutant lines of one unit and appends them to the mutant table.

The lines are drawn with shuf, whose random source is the committed seed
file, so a draw over the same files gives the same rows. Control and data
lines are drawn apart so that a draw can keep half of its rows on control.
"""
import argparse
import pathlib
import re
import subprocess
import sys

import run

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.rst"
SEED = ROOT / "dv/mutants/seed"

SKIP = re.compile(
    r"^\s*($|//|`|\(|\)|module\b|endmodule\b|input\b|output\b|inout\b|wire\b|reg\b|"
    r"parameter\b|localparam\b|genvar\b|integer\b|begin\b|end\b|endgenerate\b|generate\b|"
    r"else\s*begin\b|always\b|for\s*\(|\.[A-Za-z_]\w*\s*\()")
CONTROL = re.compile(
    r"\bif\b|\bcase\b|\?|\b\w*(valid|ready|full|empty|count|index|state|enable|push|pop|"
    r"select|sel)\w*\s*(<=|=)")
NONBLOCKING = re.compile(r"^(\s*[\w\[\]:+\-* ]+?\s*)<=")


# Replication counts, such as {(WIDTH - 1) {1'b0}}, only change widths
REPLICATION = re.compile(r"\{(\([^{}()]*\)|\w+)\s*(?=\{)")


def replicated(text, position):
    return any(low <= position < high
               for low, high in (span.span() for span in REPLICATION.finditer(text)))


def swap(pattern, replacement):
    """A fault that replaces the first match of pattern past the assignment."""
    def apply(text):
        start = 0
        assignment = NONBLOCKING.match(text)
        if assignment:
            start = assignment.end()
        for match in re.finditer(pattern, text[start:]):
            begin = start + match.start()
            if replicated(text, begin):
                continue
            return text[:begin] + match.expand(replacement) + text[start + match.end():]
        return None
    return apply


def invert_condition(text):
    match = re.search(r"\bif \((.*)\) begin", text)
    if not match:
        return None
    return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]


def off_by_one(text):
    for match in re.finditer(r"(?<![\w'])(\d+)(?![\w'])", text):
        if not replicated(text, match.start()):
            return text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]
    return None


def drop_term(text):
    """Keeps the left operand of a binary operation between = or ( and ; or )."""
    operand = r"[!~]?[\w\[\]:'-]+"
    pattern = rf"([=(]\s*)({operand})\s(\+|-|&&|\|\||&|\|)\s({operand})(\s*[;)])"
    for match in re.finditer(pattern, text):
        if not replicated(text, match.start(3)):
            return text[:match.start(2)] + match.group(2) + text[match.end(4):]
    return None


def stuck_value(text):
    for old, new in (("1'b0", "1'b1"), ("1'b1", "1'b0")):
        if old in text:
            return text.replace(old, new, 1)
    return None


# Fixed list of operators, tried from the one the row number picks onwards
OPERATORS = [
    ("equality", swap(r"==", "!=")),
    ("inequality", swap(r"!=", "==")),
    ("less or equal", swap(r"<=", "<")),
    ("greater or equal", swap(r">=", ">")),
    ("sum", swap(r"(?<=\s)\+(?=\s)", "-")),
    ("difference", swap(r"(?<=\s)-(?=\s)", "+")),
    ("and", swap(r"&&", "||")),
    ("or", swap(r"\|\|", "&&")),
    ("condition", invert_condition),
    ("constant", off_by_one),
    ("term", drop_term),
    ("stuck value", stuck_value),
]


def candidates(files, kind):
    rows = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # Generate conditions only give elaboration errors
            if SKIP.match(text) or "`" in text or re.search(r"begin\s*:\s*g_", text):
                continue
            if not any(operator(text) for _, operator in OPERATORS):
                continue
            if bool(CONTROL.search(text)) != (kind == "control"):
                continue
            rows.append(f"{path.relative_to(ROOT)}:{number}")
    return rows


def draw(rows, count):
    if not rows:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={SEED}"],
        input="\n".join(rows) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def next_id(table):
    numbers = [int(n) for n in re.findall(r"^   \* - M(\d+)$", table, re.MULTILINE)]
    return max(numbers, default=0) + 1


def cell(text):
    return "``" + text.strip() + "``"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="unit name, such as kp_fifo")
    parser.add_argument("--test", required=True, help="registered test that must catch the rows")
    parser.add_argument("--control", type=int, default=1, help="rows on control lines")
    parser.add_argument("--data", type=int, default=1, help="rows on data lines")
    arguments = parser.parse_args()

    files = sorted((ROOT / "rtl").glob(f"{arguments.unit}.v"))
    files += sorted((ROOT / "rtl").glob(f"{arguments.unit}_*.v"))
    if not files:
        sys.exit(f"no RTL file for {arguments.unit}")

    table = TABLE.read_text()
    taken = set(re.findall(r"^     - (rtl/\S+)\n     - (\d+)$", table, re.MULTILINE))
    identifier = next_id(table)
    added = []
    for kind, count in (("control", arguments.control), ("data", arguments.data)):
        pool = [row for row in candidates(files, kind) if tuple(row.split(":")) not in taken]
        for place in draw(pool, count):
            file_name, number = place.split(":")
            lines = (ROOT / file_name).read_text().splitlines()
            text = lines[int(number) - 1]
            before, after = run.context(lines, int(number) - 1)
            for step in range(len(OPERATORS)):
                name, operator = OPERATORS[(identifier + step) % len(OPERATORS)]
                mutated = operator(text)
                if mutated and mutated != text:
                    break
            added.append(
                f"   * - M{identifier:03d}\n     - {arguments.unit}\n     - {file_name}\n"
                f"     - {number}\n     - {cell(text)}\n     - {cell(mutated)}\n"
                f"     - {cell(before)}\n     - {cell(after)}\n"
                f"     - {arguments.test}\n     - not run\n")
            identifier += 1

    with TABLE.open("a") as handle:
        handle.write("".join(added))
    print(f"appended {len(added)} rows for {arguments.unit}")


if __name__ == "__main__":
    main()
