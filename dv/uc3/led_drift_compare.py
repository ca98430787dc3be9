#!/usr/bin/env python3
"""Use case 3's gammas classed NEUTRON in the LED drift run, against the same run without drift."""

import argparse
import sys
from pathlib import Path

NEUTRON = 1
NO_RECORD = 255


def load(folder):
    return (folder / "gammas.bin").read_bytes()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("steady", type=Path, help="folder of the run without drift")
    parser.add_argument("drift", type=Path, help="folder of the run with drift")
    parser.add_argument("--limit", type=float, default=0.1, help="allowed change in percentage points")
    parser.add_argument("--min-gammas", type=int, default=0, help="gammas recorded in both runs needed for a verdict")
    arguments = parser.parse_args()

    steady = load(arguments.steady)
    drift = load(arguments.drift)
    if len(steady) != len(drift):
        print(f"FAIL the runs hold {len(steady)} and {len(drift)} gammas, so their pulses differ")
        return 1

    # Gammas with a record of their own in both runs
    both = [(a, b) for a, b in zip(steady, drift) if a != NO_RECORD and b != NO_RECORD]
    count = max(len(both), 1)
    steady_rate = 100.0 * sum(a == NEUTRON for a, _ in both) / count
    drift_rate = 100.0 * sum(b == NEUTRON for _, b in both) / count
    to_neutron = sum(a != NEUTRON and b == NEUTRON for a, b in both)
    from_neutron = sum(a == NEUTRON and b != NEUTRON for a, b in both)
    changed = sum(a != b for a, b in both)

    print(f"gammas {len(steady)}, recorded in both runs {len(both)}, class changed by the drift {changed}")
    print(f"gammas classed NEUTRON: {steady_rate:.3f} % without drift, {drift_rate:.3f} % with it "
          f"({to_neutron} became NEUTRON, {from_neutron} stopped being NEUTRON)")

    failures = []
    if len(both) < arguments.min_gammas:
        failures.append(f"{len(both)} gammas recorded in both runs, fewer than {arguments.min_gammas}")
    if abs(drift_rate - steady_rate) > arguments.limit:
        failures.append(f"the drift moves gammas classed NEUTRON by {drift_rate - steady_rate:+.3f} points, "
                        f"more than {arguments.limit}")
    for failure in failures:
        print("FAIL", failure)
    if not failures:
        print(f"PASS gammas classed NEUTRON moved {drift_rate - steady_rate:+.3f} percentage points by the drift")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
