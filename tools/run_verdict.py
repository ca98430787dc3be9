#!/usr/bin/env python3
"""Judges one gatesyn run (lint or synthesis) from its run record, log and exit code."""
import json
import re
import sys

CLOCK_RESULT = re.compile(r"the clock of \d+ ps is (met with \d+ ps to spare|missed by \d+ ps)")
KNOWN_LINE = re.compile(
    r"^(ERROR|Warning|Note): (\[[A-Z]+-[0-9]+[^\]]*\] )?|^generated-by: |^\S+(/\S+)*\.\S+$|^\S+/\S+$")


def main():
    step, record_path, log_path, exit_text = sys.argv[1:5]
    exit_code = int(exit_text)
    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = [line.rstrip("\n") for line in log if line.strip()]

    problems = []
    try:
        with open(record_path, encoding="utf-8") as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        record = {}
        problems.append(f"no readable run record ({error})")

    if record:
        if record.get("schema") != "run-record/0" or record.get("step") != step:
            problems.append(f"the run record is not of a {step} run")
        if record.get("exit_code") != exit_code:
            problems.append(f"the record says exit {record.get('exit_code')}, the run gave {exit_code}")
        if record.get("end") != "pass":
            problems.append(f"the run ended as {record.get('end')}")
        for reason in record.get("reasons", []):
            problems.append(f"{reason.get('code')}: {reason.get('detail')}")
        for check in record.get("checks", []):
            if check.get("state") not in ("pass", "off"):
                problems.append(f"check {check.get('name')} is {check.get('state')}")
    if exit_code != 0:
        problems.append(f"exit code {exit_code}")

    # A synthesis run passes only at its clock, and only if it says so
    timing = ""
    if step == "synthesis" and record:
        timing = record.get("native", "")
        clock = CLOCK_RESULT.search(timing)
        if clock is None:
            problems.append(f"no clock result in the run record: {timing}")
        elif clock.group(1).startswith("missed"):
            problems.append(f"the clock is {clock.group(1)}")

    unparsed = [line for line in lines if not KNOWN_LINE.match(line)]
    problems.extend(f"unparsed line: {line}" for line in unparsed)
    warnings = [line for line in lines if line.startswith(("ERROR", "Warning"))]

    name = log_path.rsplit("/", 1)[-1].removesuffix(".log")
    for line in warnings:
        print(f"{name}: {line}")
    if problems:
        for problem in problems:
            print(f"{name}: FAIL {problem}")
        return 1
    print(f"{name}: {step} passed ({len(warnings)} warnings): {record.get('claim')}")
    if timing:
        print(f"{name}: {timing}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
