#!/usr/bin/env python3
"""Floating-point template fit of use case 3, against the block's records."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

import psd_reference
from psd_reference import GAMMA, NEUTRON, AMBIGUOUS, REJECT, CLASS_NAMES, load, match, rate

FEATURES = 12
FOREST_REASON = 1 << 9


narrow_parse_trees = psd_reference.parse_trees


def parse_trees(settings):
    """Node fields with the four-bit feature indices of the fit."""
    trees = narrow_parse_trees(settings)
    for tree, words in zip(trees, settings["trees"]):
        word = np.array([int(w, 16) for w in words], dtype=np.uint64)
        tree["x"] = tree["x"] | ((word >> np.uint64(55)) & np.uint64(1)).astype(np.int64) << 3
        tree["y"] = tree["y"] | ((word >> np.uint64(54)) & np.uint64(1)).astype(np.int64) << 3
    return trees


# classify() looks the parser up at call time, so the wide one serves every forest
psd_reference.parse_trees = parse_trees


def pulse(shape, tau):
    """Two-exponential pulse of unit amplitude, tau samples after its start."""
    tau = np.asarray(tau, dtype=np.float64)
    late = np.maximum(tau, 0.0)
    fast = (1.0 - shape["slow_fraction"]) * np.exp(-late / shape["fast"])
    slow = shape["slow_fraction"] * np.exp(-late / shape["slow"])
    return np.where(tau < 0, 0.0, (fast + slow) * (1.0 - np.exp(-late / shape["rise"])))


def crossing(shape, fraction, delay):
    """Time after the start at which 64 g(x - D) - F g(x) first turns non-negative."""
    cfd = lambda x: 64.0 * pulse(shape, x - delay) - fraction * pulse(shape, x)
    grid = np.arange(delay, delay + 64.0, 1.0 / 256)
    above = np.flatnonzero(cfd(grid) >= 0)
    if len(above) == 0 or above[0] == 0:
        sys.exit("the template's CFD signal has no crossing")
    low, high = grid[above[0] - 1], grid[above[0]]
    for _ in range(60):
        middle = 0.5 * (low + high)
        low, high = (middle, high) if cfd(middle) < 0 else (low, middle)
    return high


def basis(fit, settings):
    """The orthonormal templates u1 and u2 of each phase over the window, in floating point."""
    fraction, delay = settings["cfd_fraction"], settings["cfd_delay"]
    gamma, neutron = fit["gamma_template"], fit["neutron_template"]
    gamma_zero = crossing(gamma, fraction, delay)
    neutron_zero = crossing(neutron, fraction, delay)
    offsets = fit["fit_start"] + np.arange(fit["fit_len"])
    u = np.zeros((4, 2, fit["fit_len"]))
    for phase in range(4):
        x = offsets - (2 * phase + 1) / 8.0
        g = pulse(gamma, x + gamma_zero)
        n = pulse(neutron, x + neutron_zero)
        u[phase, 0] = g / np.linalg.norm(g)
        v = n - (n @ u[phase, 0]) * u[phase, 0]
        u[phase, 1] = v / np.linalg.norm(v)
    return u


def rounded_weights(u):
    scaled = 32768.0 * u
    return np.clip(np.sign(scaled) * np.floor(np.abs(scaled) + 0.5), -32768, 32767).astype(np.int64)


def conditioned(settings, samples):
    """y in 1/64 LSB above the float baseline that psd_reference uses, and the float CFD."""
    raw = samples.astype(np.int64)
    valid = (raw >> 15) & 1 == 1
    code = ((raw & 0x3FFF) ^ 0x2000) - 0x2000
    before = settings["window_before"]
    quiet = np.s_[:, before - 32 - (1 << settings["bl_log2"]) : before - 32]
    baseline = np.where(valid[quiet], code[quiet], 0).sum(axis=1) / np.maximum(valid[quiet].sum(axis=1), 1)
    y = np.where(valid, 64.0 * (code - baseline[:, None]), 0.0)
    delay = settings["cfd_delay"]
    cfd = np.zeros_like(y)
    cfd[:, delay:] = 64.0 * y[:, :-delay] - settings["cfd_fraction"] * y[:, delay:]
    return y, cfd


def fit_features(settings, fit, u, samples, triggered, trigger):
    """FIT_A, FIT_B, FIT_ENERGY and FIT_RESIDUAL in floating point, at the block's scales.

    The phase comes from the crossing on the straight line through the CFD samples
    around the float trigger, and the sums use the unrounded templates times 2^15.
    """
    y, cfd = conditioned(settings, samples)
    rows = np.arange(y.shape[0])
    t = settings["window_before"] + np.where(triggered, trigger, 0)
    now, after = cfd[rows, t], cfd[rows, t + 1]
    fine = np.clip(-now / np.where(after > now, after - now, 1.0), 0.0, 63.0 / 64)
    phase = np.floor(4.0 * fine).astype(np.int64)
    columns = t[:, None] + fit["fit_start"] + np.arange(fit["fit_len"])[None, :]
    if columns.min() < 0 or columns.max() >= y.shape[1]:
        sys.exit("the fit window reaches outside the pulse windows")
    window = y[rows[:, None], columns]
    c1 = 32768.0 * np.einsum("ij,ij->i", window, u[phase, 0])
    c2 = 32768.0 * np.einsum("ij,ij->i", window, u[phase, 1])
    energy = np.einsum("ij,ij->i", window, window)
    residual = energy - (c1 * c1 + c2 * c2) / 2.0**30
    return np.stack([c1 / 2.0**8, c2 / 2.0**8, energy / 2.0**16, residual / 2.0**16], axis=1), phase


def forest_settings(settings, forest):
    return dict(settings, trees=forest["trees"], neutron_thr=forest["neutron_thr"], gamma_thr=forest["gamma_thr"])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="folder holding settings.json, fit.json, pulses.bin and records.bin")
    parser.add_argument("--min-pulses", type=int, default=0, help="recorded pulses of each forest needed")
    parser.add_argument("--limit", type=float, default=0.1, help="allowed excess in percentage points")
    parser.add_argument("--reject-limit", type=float, default=1.0,
                        help="allowed share of the pulses rejected by the residual tree, in percent")
    arguments = parser.parse_args()

    settings, windows, records = load(arguments.folder)
    fit = json.loads((arguments.folder / "fit.json").read_text())
    words = np.fromfile(arguments.folder / "records.bin", dtype="<u4").reshape(-1, 8)
    bank = (words[:, 1] >> 28) & 1
    reasons = (words[:, 6] >> 16) & 0xFFF
    failures = []

    # The weights the testbench wrote against the recipe applied here
    u = basis(fit, settings)
    written = np.array(fit["weights"], dtype=np.int64).reshape(4, 2, -1)[:, :, : fit["fit_len"]]
    worst = int(np.abs(rounded_weights(u) - written).max())
    print(f"weights written against the recipe in floating point: largest difference {worst}")
    if worst > 1:
        failures.append(f"the written weights differ from the recipe by up to {worst}")

    found = match(windows, records)
    kept = found >= 0
    pulse_index = found[kept]
    block = records["cls"][kept]
    block_bank = bank[kept]
    forest_only = reasons[kept] == FOREST_REASON
    samples = windows["samples"][pulse_index]
    feature = np.full((len(pulse_index), FEATURES), np.nan)
    feature[:, :8], triggered, trigger = psd_reference.features(settings, samples)
    feature[:, 8:], _ = fit_features(settings, fit, u, samples, triggered, trigger)
    neutron = windows["neutron"][pulse_index] == 1
    gamma = ~neutron
    print(f"pulse windows {len(windows)}, records {len(found)}, matched to one pulse {len(block)} "
          f"({np.count_nonzero(gamma)} gamma, {np.count_nonzero(neutron)} neutron)")

    figures = {}
    for name in ("fit", "combined"):
        forest = fit["forests"][name]
        mine = block_bank == forest["bank"]
        reference = np.where(triggered, psd_reference.classify(forest_settings(settings, forest), feature), REJECT)
        if forest["residual_tree"] >= 0:
            residual = dict(forest, trees=[forest["trees"][forest["residual_tree"]]], neutron_thr=1, gamma_thr=-1)
            reference_rejected = psd_reference.classify(forest_settings(settings, residual), feature) == REJECT
        else:
            reference_rejected = np.zeros(len(block), dtype=bool)
        block_rejected = (block == REJECT) & forest_only
        figures[name] = {
            "pulses": np.count_nonzero(mine),
            "block": rate(block == NEUTRON, gamma & mine),
            "reference": rate(reference == NEUTRON, gamma & mine),
            "block_ng": rate(block == GAMMA, neutron & mine),
            "reference_ng": rate(reference == GAMMA, neutron & mine),
            "block_rejected": rate(block_rejected, mine),
            "reference_rejected": rate(reference_rejected, mine),
            "same": np.count_nonzero((block == reference) & mine),
        }
        print(f"forest on {forest['description']} (bank {forest['bank']}): {figures[name]['pulses']} pulses, "
              f"same class as the reference for {figures[name]['same']}")
        print(f"  {'':34}{'block':>10}{'reference':>12}")
        print(f"  {'gamma as NEUTRON, %':34}{figures[name]['block']:10.3f}{figures[name]['reference']:12.3f}")
        print(f"  {'neutron as GAMMA, %':34}{figures[name]['block_ng']:10.3f}{figures[name]['reference_ng']:12.3f}")
        for cls in (AMBIGUOUS, REJECT):
            print(f"  {CLASS_NAMES[cls] + ', %':34}{100.0 * np.mean(block[mine] == cls):10.3f}"
                  f"{100.0 * np.mean(reference[mine] == cls):12.3f}")
        print(f"  {'rejected by the forest alone, %':34}{figures[name]['block_rejected']:10.3f}"
              f"{figures[name]['reference_rejected']:12.3f}")
        if figures[name]["pulses"] < arguments.min_pulses:
            failures.append(f"{figures[name]['pulses']} recorded pulses on the {name} forest, "
                            f"fewer than {arguments.min_pulses}")
        if figures[name]["block_rejected"] > arguments.reject_limit:
            failures.append(f"the {name} forest rejects {figures[name]['block_rejected']:.3f} % of the clean pulses, "
                            f"more than {arguments.reject_limit} %")

    excess = figures["fit"]["block"] - figures["fit"]["reference"]
    if excess > arguments.limit:
        failures.append(f"gamma-to-neutron {figures['fit']['block']:.3f} % of the fit forest exceeds the reference "
                        f"{figures['fit']['reference']:.3f} % by more than {arguments.limit} percentage points")
    for failure in failures:
        print("FAIL", failure)
    if not failures:
        print(f"PASS gamma-to-neutron excess of the fit forest {excess:+.3f} percentage points, "
              f"combined forest {figures['combined']['block']:.3f} %")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
