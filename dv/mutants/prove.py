#!/usr/bin/env python3
"""Proves surviving mutant rows equivalent to the design with Yosys's equivalence passes.

Each row's fault is applied to a copy of rtl/ under build/mutant_proofs/, as
run.py does. Gold is the unit from rtl/, gate the unit from the copy, and the
macros stay black boxes in both. Every signal of the same name is matched
except the register that the row changes and the wires that only carry its
value onward, so the proof shows that the unit's outputs and every other
register agree from any state in which the matched signals agree, which
includes every state after a reset.
"""
import argparse
import pathlib
import re
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run  # noqa: E402

ROOT = run.ROOT
WORK = ROOT / "build/mutant_proofs"
MACROS = ["fakeram7_2048x39", "fakeram7_256x32", "fakeregfile_128x64", "fakeregfile_64x64"]
MACRO_FILES = ["rtl/macros/kp_model_ram_sp.v", "rtl/macros/kp_model_regfile.v"] + [
    f"rtl/macros/{name}.v" for name in MACROS]

# Rows proved here: the unit's top module, its RTL as its tests build it, and
# the wires that only carry the changed register's value onward, which are
# left unmatched with it. M032 is not here, because its register is harmless
# only in states that a reset reaches, and these passes take no reset
# assumption.
UNITS = {
    "M027": ("kp_fe", ["rtl/kp_mul32x16.v", "rtl/kp_fe.v"], ["span_diff"]),
    "M036": ("kp_hist", ["rtl/kp_ram_sp.v", "rtl/kp_mul32x16.v", "rtl/kp_hist_rmw.v",
                         "rtl/kp_hist_search.v", "rtl/kp_hist.v"], []),
}
SEQUENCE_STEPS = 4
PROVEN = re.compile(r"Of those cells (\d+) are proven and 0 are unproven")


def read_unit(top, tree, files, name):
    sources = " ".join(str(tree / path) for path in files + MACRO_FILES)
    blackboxes = " ".join(f"--blackboxed-module {macro}" for macro in MACROS)
    return (f"read_slang -I {tree / 'rtl'} --top {top} {blackboxes} {sources}\n"
            f"rename {top} {name}\n"
            f"design -stash {name}\n")


def prove(row, wall):
    top, files, carried = UNITS[row["id"]]
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "gate").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "gate/rtl")
    if not run.apply(row, folder / "gate"):
        return "line gone"

    # The changed register is left unmatched
    register = re.match(r"\s*(\w+)", row["old"]).group(1)
    (folder / "unmatched.txt").write_text("".join(name + "\n" for name in [register] + carried))
    script = (read_unit(top, ROOT, files, "gold") + read_unit(top, folder / "gate", files, "gate") +
              "design -copy-from gold -as gold gold\n"
              "design -copy-from gate -as gate gate\n"
              "proc\nmemory\nopt_clean\n"
              f"equiv_make -blacklist {folder / 'unmatched.txt'} gold gate equiv\n"
              "hierarchy -top equiv\n"
              "async2sync\n"
              f"equiv_simple -seq {SEQUENCE_STEPS}\n"
              f"equiv_induct -seq {SEQUENCE_STEPS}\n"
              "equiv_status\n")
    (folder / "equiv.ys").write_text(script)
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(folder / "equiv.log"), str(folder / "equiv.ys")],
                                stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                timeout=wall, check=False)
    except subprocess.TimeoutExpired:
        return "time-out"
    log = (folder / "equiv.log").read_text(errors="replace")
    match = PROVEN.search(log)
    if result.returncode != 0 or not match or "Equivalence successfully proven!" not in log:
        return "not proved"
    return f"equivalent ({match.group(1)} signals)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", default=",".join(UNITS), help="rows to prove, such as M027,M036")
    parser.add_argument("--wall", type=int, default=1200, help="wall-clock limit of one proof")
    arguments = parser.parse_args()

    wanted = arguments.ids.split(",")
    chosen = [row for row in run.rows() if row["id"] in wanted]
    unknown = set(wanted) - set(UNITS)
    if unknown or len(chosen) != len(wanted):
        print(f"no proof set up for {', '.join(sorted(unknown)) or 'a missing row'}")
        return 1

    failed = 0
    for row in chosen:
        outcome = prove(row, arguments.wall)
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}: {outcome}")
        failed += not outcome.startswith("equivalent")
    print(f"{len(chosen) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
