#!/usr/bin/env python3
"""Judges one finished layout from its sign-off figures and prints them as a table row."""

import sys

# The block's one clock runs at 500 MHz
CLOCK_PERIOD_PS = 2000.0

RULES = [
    ("clock_period_ps_clk", lambda value: value == CLOCK_PERIOD_PS, "period of clk, in ps"),
    ("route_drc", lambda value: value == 0, "router DRC violations"),
    ("unrouted_nets", lambda value: value == 0, "unrouted signal nets"),
    ("ports_without_min_max", lambda value: value == 0, "ports without a minimum and a maximum delay"),
    ("setup_WC_wns_ps", lambda value: value >= 0, "setup slack at WC"),
    ("setup_BC_wns_ps", lambda value: value >= 0, "setup slack at BC"),
    ("hold_WC_wns_ps", lambda value: value >= 0, "hold slack at WC"),
    ("hold_BC_wns_ps", lambda value: value >= 0, "hold slack at BC"),
]


def read_figures(path):
    figures = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2:
                figures[words[0]] = words[1]
    return figures


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: signoff_check.py TOP SIGNOFF_FILE ELAPSED_S")
    top, path, elapsed = sys.argv[1:]
    try:
        figures = read_figures(path)
    except OSError as error:
        sys.exit(f"{top}: no sign-off figures ({error})")

    failures = []
    for name, passes, text in RULES:
        if name not in figures:
            failures.append(f"{name} missing from {path}")
            continue
        value = float(figures[name])
        if not passes(value):
            failures.append(f"{text}: {figures[name]}")
    for name, value in figures.items():
        clock = name[len("clock_period_ps_"):]
        if name.startswith("clock_period_ps_") and clock != "clk" and float(value) != CLOCK_PERIOD_PS:
            failures.append(f"period of {clock}, in ps: {value}")

    columns = ["cells", "cell_area_um2", "setup_WC_wns_ps", "setup_WC_tns_ps", "hold_BC_wns_ps",
               "hold_BC_tns_ps", "setup_BC_wns_ps", "hold_WC_wns_ps", "route_drc", "unrouted_nets"]
    print("| unit | " + " | ".join(columns) + " | run time, s |")
    print(f"| {top} | " + " | ".join(figures.get(name, "?") for name in columns) + f" | {elapsed} |")
    for failure in failures:
        print(f"{top}: layout fails: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
