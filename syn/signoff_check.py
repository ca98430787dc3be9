#!/usr/bin/env python3
"""Judges one finished layout from its sign-off figures and prints them as a table row."""

import math
import sys

# The block's one clock runs at 500 MHz
CLOCK_PERIOD_PS = 2000.0

RULES = [
    ("clock_period_ps_clk", lambda value: value == CLOCK_PERIOD_PS, "period of clk, in ps"),
    ("route_drc", lambda value: value == 0, "router DRC violations"),
    ("route_drc_report_lines", lambda value: value == 0, "lines in the router's DRC report"),
    ("final_drc_report_lines", lambda value: value == 0, "lines in the DRC report of the finished layout"),
    ("wiring_faults", lambda value: value == 0, "opens, dead ends, rings and joints in the wiring"),
    ("unrouted_nets", lambda value: value == 0, "unrouted signal nets"),
    ("ports_without_min_max", lambda value: value == 0, "ports without a minimum and a maximum delay"),
    ("setup_WC_wns_ps", lambda value: value >= 0, "setup slack at WC"),
    ("setup_BC_wns_ps", lambda value: value >= 0, "setup slack at BC"),
    ("hold_WC_wns_ps", lambda value: value >= 0, "hold slack at WC"),
    ("hold_BC_wns_ps", lambda value: value >= 0, "hold slack at BC"),
    ("setup_WC_tns_ps", lambda value: value >= 0, "total negative setup slack at WC"),
    ("setup_BC_tns_ps", lambda value: value >= 0, "total negative setup slack at BC"),
    ("hold_WC_tns_ps", lambda value: value >= 0, "total negative hold slack at WC"),
    ("hold_BC_tns_ps", lambda value: value >= 0, "total negative hold slack at BC"),
]

# Figures that the hook writes besides those judged, one number each but the
# die, which is its width x height
REPORTED = ["cells", "macros", "cell_area_um2", "signal_nets"]
CLOCK_PREFIX = "clock_period_ps_"


def number(text):
    """A finite number, or None"""
    try:
        value = float(text)
    except ValueError:
        return None
    return value if math.isfinite(value) else None


def read_figures(path):
    """The figures of the file by name, and the lines that are not a known figure"""
    figures, unknown = {}, []
    known = {name for name, _, _ in RULES} | set(REPORTED)
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            name, values = words[0], words[1:]
            if name == "ports_without_min_max":
                # the count, then the first ten such ports
                good = len(values) >= 1 and number(values[0]) is not None
                values = values[:1]
            elif name == "die_um":
                good = len(values) == 3 and values[1] == "x" and None not in (number(values[0]), number(values[2]))
            else:
                good = (name in known or name.startswith(CLOCK_PREFIX)) and len(values) == 1 \
                    and number(values[0]) is not None
            if not good or name in figures:
                unknown.append(line.rstrip("\n"))
            else:
                figures[name] = " ".join(values)
    return figures, unknown


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: signoff_check.py TOP ELAPSED_S FIGURE_FILE...")
    top, elapsed, paths = sys.argv[1], sys.argv[2], sys.argv[3:]
    figures, failures = {}, []
    for path in paths:
        try:
            file_figures, unknown = read_figures(path)
        except (OSError, UnicodeDecodeError) as error:
            sys.exit(f"{top}: no sign-off figures ({error})")
        failures += [f"line not understood in {path}: {line!r}" for line in unknown]
        failures += [f"{name} given twice, the second time in {path}" for name in file_figures if name in figures]
        figures.update(file_figures)
    path = " ".join(paths)
    for name in REPORTED + ["die_um"]:
        if name not in figures:
            failures.append(f"{name} missing from {path}")
    for name, passes, text in RULES:
        if name not in figures:
            failures.append(f"{name} missing from {path}")
            continue
        value = float(figures[name])
        if not passes(value):
            failures.append(f"{text}: {figures[name]}")
    for name, value in figures.items():
        clock = name[len(CLOCK_PREFIX):]
        if name.startswith(CLOCK_PREFIX) and clock != "clk" and float(value) != CLOCK_PERIOD_PS:
            failures.append(f"period of {clock}, in ps: {value}")

    columns = ["cells", "cell_area_um2", "setup_WC_wns_ps", "setup_WC_tns_ps", "hold_BC_wns_ps",
               "hold_BC_tns_ps", "setup_BC_wns_ps", "hold_WC_wns_ps", "route_drc", "final_drc_report_lines", "unrouted_nets",
               "wiring_faults"]
    print("| unit | " + " | ".join(columns) + " | run time, s |")
    print(f"| {top} | " + " | ".join(figures.get(name, "?") for name in columns) + f" | {elapsed} |")
    for failure in failures:
        print(f"{top}: layout fails: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
