#!/usr/bin/env python3
"""Recovered pile-up of use case 3 against the floating-point classifier on the first pulses alone."""

import argparse
import sys
from pathlib import Path

import numpy as np

from psd_reference import GAMMA, NEUTRON, REJECT, classify, features, load, match, rate


def evaluate(folder):
    settings, windows, records = load(folder)
    found = match(windows, records)
    kept = found >= 0
    pulse = found[kept]

    # The windows hold the first pulses without their second, with the noise the block saw
    feature, triggered, _ = features(settings, windows["samples"][pulse])
    reference = np.where(triggered, classify(settings, feature), REJECT)
    return {
        "settings": settings,
        "windows": len(windows),
        "records": len(found),
        "block": records["cls"][kept],
        "recovered": records["recovered"][kept] == 1,
        "paired": windows["second_amplitude"][pulse] > 0,
        "neutron": windows["neutron"][pulse] == 1,
        "reference": reference,
    }


def share_table(run, selected):
    block, reference = run["block"], run["reference"]
    print(f"{'':34}{'events':>9}{'block':>10}{'reference':>12}")
    rows = {}
    for name, population in (("gamma", ~run["neutron"]), ("neutron", run["neutron"])):
        events = selected & population
        rows[name] = (np.count_nonzero(events), rate(block == NEUTRON, events), rate(reference == NEUTRON, events))
        print(f"{name + ' classed NEUTRON, %':34}{rows[name][0]:9d}{rows[name][1]:10.3f}{rows[name][2]:12.3f}")
    return rows


def pairs(run, arguments):
    recovered = run["recovered"]
    paired = run["paired"]
    print(f"{np.count_nonzero(paired)} matched first pulses with a second, {np.count_nonzero(recovered)} recovered "
          f"({np.count_nonzero(recovered & ~run['neutron'])} gamma, {np.count_nonzero(recovered & run['neutron'])} "
          f"neutron), {np.count_nonzero(paired & (run['block'] == REJECT) & ~recovered)} REJECT")
    print("Recovered events")
    rows = share_table(run, recovered)

    failures = []
    if np.count_nonzero(recovered & ~paired):
        failures.append(f"{np.count_nonzero(recovered & ~paired)} recovered events without a second pulse")
    for name in ("gamma", "neutron"):
        if rows[name][0] < arguments.min_recovered:
            failures.append(f"{rows[name][0]} recovered {name}s, fewer than {arguments.min_recovered}")
    gamma_excess = rows["gamma"][1] - rows["gamma"][2]
    neutron_loss = rows["neutron"][2] - rows["neutron"][1]
    if gamma_excess > arguments.gamma_limit:
        failures.append(f"recovered gammas classed NEUTRON {rows['gamma'][1]:.3f} % exceed the reference "
                        f"{rows['gamma'][2]:.3f} % by more than {arguments.gamma_limit} percentage points")
    if neutron_loss > arguments.neutron_limit:
        failures.append(f"recovered neutrons classed NEUTRON {rows['neutron'][1]:.3f} % fall below the reference "
                        f"{rows['neutron'][2]:.3f} % by more than {arguments.neutron_limit} percentage points")
    return failures, f"gamma excess {gamma_excess:+.3f}, neutron shortfall {neutron_loss:+.3f} percentage points"


def mixed(run, arguments):
    block = run["block"]
    classified = block != REJECT
    recovered = run["recovered"]
    print(f"{np.count_nonzero(run['paired'])} matched pulses with a second, {np.count_nonzero(recovered)} recovered, "
          f"{np.count_nonzero(classified)} classified")
    print("All matched events")
    share_table(run, np.ones_like(classified))
    print("Recovered events")
    share_table(run, recovered)
    print("Classified events, recovered ones included")
    rows = share_table(run, classified)

    failures = []
    if len(block) < arguments.min_pulses:
        failures.append(f"{len(block)} recorded pulses, fewer than {arguments.min_pulses}")
    if np.count_nonzero(recovered) == 0:
        failures.append("no recovered event in the run")
    excess = rows["gamma"][1] - rows["gamma"][2]
    if excess > arguments.gamma_limit:
        failures.append(f"classified gammas classed NEUTRON {rows['gamma'][1]:.3f} % exceed the reference "
                        f"{rows['gamma'][2]:.3f} % by more than {arguments.gamma_limit} percentage points")
    return failures, f"gamma-to-neutron excess over classified gammas {excess:+.3f} percentage points"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="folder holding settings.json, pulses.bin and records.bin")
    parser.add_argument("--mode", choices=("pairs", "mixed"), required=True,
                        help="pairs: recovered events alone; mixed: every classified event of the run")
    parser.add_argument("--gamma-limit", type=float, required=True,
                        help="allowed excess of gammas classed NEUTRON, in percentage points")
    parser.add_argument("--neutron-limit", type=float, default=5.0,
                        help="allowed shortfall of recovered neutrons classed NEUTRON, in percentage points")
    parser.add_argument("--min-recovered", type=int, default=0, help="recovered events of each class needed")
    parser.add_argument("--min-pulses", type=int, default=0, help="recorded pulses needed")
    arguments = parser.parse_args()

    run = evaluate(arguments.folder)
    print(f"pulse windows {run['windows']}, records {run['records']}, matched to one pulse {len(run['block'])}")
    print(f"same class as the reference for {np.count_nonzero(run['block'] == run['reference'])}, "
          f"GAMMA in the block {np.count_nonzero(run['block'] == GAMMA)}")
    failures, summary = (pairs if arguments.mode == "pairs" else mixed)(run, arguments)
    for failure in failures:
        print("FAIL", failure)
    if not failures:
        print("PASS", summary)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
