#!/usr/bin/env python3
"""Floating-point reference classifier of use case 3, against the block's records."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

GAMMA, NEUTRON, AMBIGUOUS, REJECT = 0, 1, 2, 3
CLASS_NAMES = ("GAMMA", "NEUTRON", "AMBIGUOUS", "REJECT")
MAX_TESTS = 5


def window_dtype(length):
    return np.dtype(
        [
            ("channel", "u1"),
            ("neutron", "u1"),
            ("second_amplitude", "<u2"),
            ("second_offset", "<u4"),
            ("start", "<f8"),
            ("amplitude", "<f8"),
            ("first", "<i8"),
            ("samples", "<u2", (length,)),
        ]
    )


def load(folder):
    settings = json.loads((folder / "settings.json").read_text())
    windows = np.fromfile(folder / "pulses.bin", dtype=window_dtype(settings["window_length"]))
    words = np.fromfile(folder / "records.bin", dtype="<u4").reshape(-1, 8)
    records = {
        "timestamp": words[:, 0].astype(np.int64) | (words[:, 1].astype(np.int64) & 0xFFFF) << 32,
        "channel": (words[:, 1] >> 22) & 0xF,
        "cls": (words[:, 1] >> 26) & 0x3,
        "recovered": (words[:, 7] >> 12) & 0x1,
    }
    return settings, windows, records


def match(windows, records):
    """Index of the pulse window of every record, or -1.

    The trigger sample of these shapes lies one to four samples after the pulse
    starts; a record with no pulse, or two, in its reach is left out.
    """
    found = np.full(len(records["timestamp"]), -1, dtype=np.int64)
    start = np.floor(windows["start"]).astype(np.int64)
    for channel in range(16):
        pulses = np.flatnonzero(windows["channel"] == channel)
        pulses = pulses[np.argsort(start[pulses], kind="stable")]
        starts = start[pulses]
        mine = np.flatnonzero(records["channel"] == channel)
        stamps = records["timestamp"][mine]
        low = np.searchsorted(starts, stamps - 8, side="left")
        high = np.searchsorted(starts, stamps + 1, side="right")
        single = high - low == 1
        found[mine[single]] = pulses[low[single]]
    return found


def features(settings, samples):
    """Features 0 to 5 in 1/64 LSB, as floats, with the trigger found in floating point."""
    raw = samples.astype(np.int64)
    valid = (raw >> 15) & 1
    code = raw & 0x3FFF
    code = np.where(code >= 0x2000, code - 0x4000, code).astype(np.float64)

    # Baseline: mean of the valid samples before the pulse, as many as the block averages
    before = settings["window_before"]
    quiet = slice(before - 32 - (1 << settings["bl_log2"]), before - 32)
    if quiet.start < 0:
        sys.exit("the pulse windows hold too few samples for the baseline")
    count = np.maximum(valid[:, quiet].sum(axis=1), 1)
    baseline = (code[:, quiet] * valid[:, quiet]).sum(axis=1) / count
    y = np.where(valid == 1, 64.0 * (code - baseline[:, None]), 0.0)

    # Leading-edge arm near the pulse, then the constant-fraction crossing
    level = 64.0 * max(settings["arm_thr"], 1)
    columns = np.arange(y.shape[1])
    crossing = np.zeros_like(y, dtype=bool)
    crossing[:, 1:] = (y[:, :-1] < level) & (y[:, 1:] >= level)
    crossing[:, : before - 16] = False
    crossing[:, before + 48 :] = False
    armed = crossing.any(axis=1)
    arm = np.argmax(crossing, axis=1)

    delay = settings["cfd_delay"]
    fraction = settings["cfd_fraction"]
    cfd = np.zeros_like(y)
    cfd[:, delay:] = 64.0 * y[:, :-delay] - fraction * y[:, delay:]
    zero = np.zeros_like(y, dtype=bool)
    zero[:, 1:] = (cfd[:, :-1] < 0) & (cfd[:, 1:] >= 0)
    timeout = max(settings["arm_timeout"], 1)
    zero &= (columns[None, :] >= arm[:, None]) & (columns[None, :] <= arm[:, None] + timeout)
    triggered = armed & zero.any(axis=1)
    trigger = np.argmax(zero, axis=1) - 1

    # Sums over the gates from a running sum, and the peak over the window's last 32 samples
    running = np.concatenate([np.zeros((y.shape[0], 1)), np.cumsum(y, axis=1)], axis=1)
    rows = np.arange(y.shape[0])
    result = np.zeros((y.shape[0], 8))
    last = y.shape[1] - 1
    for index, name in enumerate(("total", "short", "tail1", "tail2", "tail3")):
        first_offset, last_offset = settings["gate_" + name]
        if last_offset < first_offset:
            continue
        low = np.clip(trigger + first_offset, 0, last)
        high = np.clip(trigger + last_offset, 0, last)
        result[:, index] = running[rows, high + 1] - running[rows, low]
    peak_first, peak_last = settings["gate_peak"]
    if peak_last >= peak_first:
        offsets = np.arange(max(peak_first, peak_last - 31), peak_last + 1)
        peak = y[rows[:, None], np.clip(trigger[:, None] + offsets[None, :], 0, last)].max(axis=1)
        result[:, 5] = np.maximum(peak, 0.0)
    result[:, 6:] = np.nan
    return result, triggered, trigger - before


def parse_trees(settings):
    trees = []
    for words in settings["trees"]:
        word = np.array([int(w, 16) for w in words], dtype=np.uint64)

        def field(lsb, width):
            return ((word >> np.uint64(lsb)) & np.uint64((1 << width) - 1)).astype(np.int64)

        low = field(0, 32)
        trees.append(
            {
                "type": field(62, 2),
                "x": field(59, 3),
                "y": field(56, 3),
                "threshold": np.where(low >= 1 << 31, low - (1 << 32), low).astype(np.float64),
                "a": field(16, 16).astype(np.float64),
                "b": field(0, 16).astype(np.float64),
                "true": field(42, 10),
                "false": field(32, 10),
            }
        )
    return trees


def classify(settings, feature):
    """The forest of the settings on floating-point features, vectorized over events."""
    events = feature.shape[0]
    rows = np.arange(events)
    total = np.zeros(events, dtype=np.int64)
    rejected = np.zeros(events, dtype=bool)
    for tree in parse_trees(settings):
        node = np.zeros(events, dtype=np.int64)
        active = np.ones(events, dtype=bool)
        score = np.zeros(events, dtype=np.int64)
        for visit in range(MAX_TESTS + 1):
            if not active.any():
                break
            kind = tree["type"][node]
            used = set(tree["x"][node[active & (kind <= 1)]]) | set(tree["y"][node[active & (kind == 1)]])
            if used & {6, 7}:
                sys.exit("the reference computes no rise or time over threshold, yet a tree tests them")
            x = feature[rows, tree["x"][node]]
            y = feature[rows, tree["y"][node]]
            if visit == MAX_TESTS:
                # A sixth word is a table fault and ends in a reject leaf
                rejected |= active
                break
            denominator_bad = active & (kind == 1) & (y <= 0)
            rejected |= denominator_bad
            active &= ~denominator_bad
            holds = np.where(kind == 0, x >= tree["threshold"][node], tree["a"][node] * x >= tree["b"][node] * y)
            holds |= kind == 2
            child = np.where(holds, tree["true"][node], tree["false"][node])
            child_kind = child >> 8
            payload = child & 0xFF
            leaf = active & (child_kind == 1)
            score = np.where(leaf, np.where(payload >= 128, payload - 256, payload), score)
            rejected |= active & (child_kind >= 2)
            active &= child_kind == 0
            node = np.where(active, payload & 0x1F, node)
        total += score
    cls = np.where(total >= settings["neutron_thr"], NEUTRON, np.where(total <= settings["gamma_thr"], GAMMA, AMBIGUOUS))
    return np.where(rejected, REJECT, cls)


def rate(mask, of):
    return 100.0 * np.count_nonzero(mask & of) / max(np.count_nonzero(of), 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="folder holding settings.json, pulses.bin and records.bin")
    parser.add_argument("--min-pulses", type=int, default=0, help="recorded pulses needed for a verdict")
    parser.add_argument("--limit", type=float, default=0.1, help="allowed excess in percentage points")
    arguments = parser.parse_args()

    settings, windows, records = load(arguments.folder)
    found = match(windows, records)
    kept = found >= 0
    pulse = found[kept]
    block = records["cls"][kept]
    feature, triggered, trigger_offset = features(settings, windows["samples"][pulse])
    reference = classify(settings, feature)
    reference = np.where(triggered, reference, REJECT)

    neutron = windows["neutron"][pulse] == 1
    gamma = ~neutron
    block_gn = rate(block == NEUTRON, gamma)
    reference_gn = rate(reference == NEUTRON, gamma)
    block_ng = rate(block == GAMMA, neutron)
    reference_ng = rate(reference == GAMMA, neutron)

    print(f"pulse windows {len(windows)}, records {len(block) + np.count_nonzero(~kept)}, "
          f"matched to one pulse {len(block)} ({np.count_nonzero(gamma)} gamma, {np.count_nonzero(neutron)} neutron)")
    print(f"reference trigger found for {np.count_nonzero(triggered)}, "
          f"same class as the block for {np.count_nonzero(reference == block)}")
    print(f"{'':24}{'block':>10}{'reference':>12}")
    print(f"{'gamma as NEUTRON, %':24}{block_gn:10.3f}{reference_gn:12.3f}")
    print(f"{'neutron as GAMMA, %':24}{block_ng:10.3f}{reference_ng:12.3f}")
    for cls in (AMBIGUOUS, REJECT):
        print(f"{CLASS_NAMES[cls] + ', %':24}{100.0 * np.mean(block == cls):10.3f}"
              f"{100.0 * np.mean(reference == cls):12.3f}")

    failures = []
    if len(block) < arguments.min_pulses:
        failures.append(f"{len(block)} recorded pulses, fewer than {arguments.min_pulses}")
    if block_gn > reference_gn + arguments.limit:
        failures.append(f"gamma-to-neutron {block_gn:.3f} % exceeds the reference {reference_gn:.3f} % "
                        f"by more than {arguments.limit} percentage points")
    for failure in failures:
        print("FAIL", failure)
    if not failures:
        print(f"PASS gamma-to-neutron excess {block_gn - reference_gn:+.3f} percentage points")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
