#!/usr/bin/env python3
"""Proves surviving mutant rows equivalent to the design.

Each row's fault is applied to a copy of rtl/ under build/mutant_proofs/, as
run.py does. Gold is the unit from rtl/ and gate the unit from the copy.

Most rows go through Yosys's equivalence passes with the macros as black
boxes. Every signal of the same name is matched except the register that the
row changes and the wires that only carry its value onward, so the proof
shows that the unit's outputs and every other register agree from any state
in which the matched signals agree, which includes every state after a reset.

A row whose register is harmless only in states that a reset reaches is
proved on a miter instead: both copies start in one power-up state, reset is
asserted in the first cycle, and k-induction shows that the outputs agree in
every cycle after it. For a row listed in TIED, the registers outside the
changed register's fan-out are tied rather than proved: their next-state logic
is the same text in both copies and reads none of the fan-out, so from the
shared power-up state they agree in every cycle by construction.
"""
import argparse
import json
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

# Rows proved by the equivalence passes: the unit's top module, its RTL as its
# tests build it, and the wires that only carry the changed register's value
# onward, which are left unmatched with it
UNITS = {
    "M027": ("kp_fe", ["rtl/kp_mul32x16.v", "rtl/kp_fe.v"], ["span_diff"]),
    "M036": ("kp_hist", ["rtl/kp_ram_sp.v", "rtl/kp_mul32x16.v", "rtl/kp_hist_rmw.v",
                         "rtl/kp_hist_search.v", "rtl/kp_hist.v"], []),
}
SEQUENCE_STEPS = 4

# Rows proved on a reset miter: the unit's top module, its RTL, the miter
# harness, and for each register that may differ the condition under which it
# must agree. M032 changes the reset value of the write sequencer's half flag,
# which is only read while a burst is active, and its delayed copy is only
# read with the beat it came with. M045 changes the reset value of the
# recovery engine's first-sample flag, which is only read while the level
# window sums.
MITERS = {
    "M032": ("kp_dma", ["rtl/kp_fifo.v", "rtl/kp_ram_1r1w.v", "rtl/kp_dma_counter.v",
                        "rtl/kp_dma_accounting.v", "rtl/kp_dma_ring.v", "rtl/kp_dma.v"],
             "dv/formal/kp_dma_miter.sv",
             {"seq_high_reg": "seq_active_reg", "read_high_reg": "read_pending_reg"}),
    "M045": ("kp_recover", ["rtl/kp_mul32x16.v", "rtl/kp_recover.v"],
             "dv/formal/kp_recover_miter.sv",
             {"sum_first_reg": "sum_on_reg"}),
    # M049 reloads the engine's margin verdict in every tracking cycle instead
    # of once at POS_MARGIN. Its inputs, the level and the bound, do not change
    # after POS_LEVEL, so the verdict only has to agree where it is read, at
    # POS_DECIDE (position 6) while tracking.
    "M049": ("kp_recover", ["rtl/kp_mul32x16.v", "rtl/kp_recover.v"],
             "dv/formal/kp_recover_miter.sv",
             {"margin_ok_reg": "(gold.tracking && gold.pos_reg == 8'd6)"}),
    # M053 drops bit 55 of the scaled Q from the residual's clamp test. That
    # bit is set only when c1 and c2 are both -2^25 with s = 17, which needs
    # sums that wrap at 2^42, so the row holds only under the engine's input
    # contract: the harness assumes it and carries the bound of the sums from
    # the stream to the scaled Q in helper invariants. The clamp bit is loaded
    # at step 10 even from the power-up state, so it only has to agree where
    # it is read, at step 11, when the feature is written. The weight memories
    # are the proof model that returns a free word on every read.
    "M053": ("kp_fit", ["dv/formal/fakeram7_256x32.v", "rtl/kp_mul32x16.v", "rtl/kp_ram_sp.v",
                        "rtl/kp_fit_mac.v", "rtl/kp_fit.v"],
             "dv/formal/kp_fit_miter.sv",
             {"residual_low_reg": "(gold.step_reg[11])"}),
    # M061 changes the reset value of the start of the LED dead level, which
    # is only compared with the age of the last fire. From reset to the first
    # fire the age rests at the minimum gap, above every 12-bit start, and a
    # fire loads the start in both copies.
    "M061": ("kp_led", ["rtl/kp_mul32x16.v", "rtl/kp_led_engine.v", "rtl/kp_led_track.v",
                        "rtl/kp_led.v"],
             "dv/formal/kp_led_miter.sv",
             {"dead_open_reg": "(gold.age_reg != `KP_LED_MIN_GAP)"}),
}
# Induction depth of a miter row whose register must agree only some cycles
# after it was loaded, if deeper than MITER_DEPTH
MITER_DEPTHS = {"M049": 8, "M053": 5}
MITER_DEPTH = 3
# Miter rows whose registers outside the changed register's fan-out are tied.
# A solver asked to prove that two copies of a carry-save multiplier agree on
# equal operands does not finish, and kp_fit holds four of them.
TIED = {"M053"}
# Miter rows whose memories the solver sees as registers. The induction step of
# kp_led, which keeps its tracking state in ten 16-word memories, does not
# finish while the solver holds them as arrays.
FLAT_MEMORIES = {"M061"}
MITER_COVER_DEPTH = 30
FLOP_TYPES = {"$dff", "$adff", "$sdff", "$dffe", "$sdffe", "$adffe"}
PROVEN = re.compile(r"Of those cells (\d+) are proven and 0 are unproven")


def read_unit(top, tree, files, name):
    sources = " ".join(str(tree / path) for path in files + MACRO_FILES)
    blackboxes = " ".join(f"--blackboxed-module {macro}" for macro in MACROS)
    return (f"read_slang -I {tree / 'rtl'} --top {top} {blackboxes} {sources}\n"
            f"rename {top} {name}\n"
            f"design -stash {name}\n")


def mutated_copy(row):
    """The row's folder with the fault applied under gate/, or None."""
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "gate").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "gate/rtl")
    return folder if run.apply(row, folder / "gate") else None


def prove(row, wall):
    top, files, carried = UNITS[row["id"]]
    folder = mutated_copy(row)
    if folder is None:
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


def list_state(top, files, folder):
    """Registers and memories of the unit, by their flattened names."""
    sources = " ".join(str(ROOT / path) for path in files)
    script = (f"read_slang -I {ROOT / 'rtl'} --top {top} {sources}\n"
              f"hierarchy -top {top}\nproc\nflatten\nmemory_collect\n"
              f"write_json {folder / 'state.json'}\n")
    (folder / "state.ys").write_text(script)
    subprocess.run(["yosys", "-q", str(folder / "state.ys")], check=True,
                   stdout=subprocess.DEVNULL)
    module = json.loads((folder / "state.json").read_text())["modules"][top]
    flop_bits = set()
    words = []
    for cell in module["cells"].values():
        if cell["type"] in FLOP_TYPES:
            flop_bits.update(cell["connections"]["Q"])
        elif cell["type"] == "$mem_v2":
            name = cell["parameters"]["MEMID"].lstrip("\\")
            first = int(cell["parameters"]["OFFSET"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            words += [f"{name}[{index}]" for index in range(first, first + size)]
    registers = []
    named = set()
    for name, net in module["netnames"].items():
        if not net["hide_name"] and all(bit in flop_bits for bit in net["bits"]):
            registers.append(name)
            named.update(net["bits"])
    # A flop without a name could not be matched, so the proof would not be
    # sound about it
    if flop_bits - named:
        raise RuntimeError(f"{len(flop_bits - named)} flop bits of {top} have no register name")
    return sorted(registers), words


def fanout(top, folder, registers, start):
    """Registers and memories that the register start reaches, itself included."""
    module = json.loads((folder / "state.json").read_text())["modules"][top]
    readers = {}
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        inputs = [bit for port, bits in cell["connections"].items()
                  if directions.get(port) == "input" for bit in bits]
        outputs = [bit for port, bits in cell["connections"].items()
                   if directions.get(port) == "output" for bit in bits]
        for bit in inputs:
            readers.setdefault(bit, []).append((name, outputs))
    reached = set(module["netnames"][start]["bits"])
    cells = set()
    pending = list(reached)
    while pending:
        for name, outputs in readers.get(pending.pop(), []):
            cells.add(name)
            for bit in outputs:
                if bit not in reached:
                    reached.add(bit)
                    pending.append(bit)
    names = {name for name in registers if set(module["netnames"][name]["bits"]) & reached}
    names |= {cell["parameters"]["MEMID"].lstrip("\\") for name, cell in module["cells"].items()
              if name in cells and cell["type"] == "$mem_v2"}
    return names


def write_state(registers, words, relations, path, tied=None):
    """The miter's state list: equal at power-up, then equal or related.

    With tied, a set of names, every register and memory word not in it is
    assumed equal in every cycle instead of proved."""
    lines = ["// Written by dv/mutants/prove.py from the registers of the unit\n",
             "always @(*) begin\n", "  if (!started) begin\n"]
    lines += [f"    assume (gold.{name} == gate.{name});\n" for name in registers + words]
    lines.append("  end else begin\n")
    for name in registers + words:
        memory = name.rsplit("[", 1)[0] if name in words else name
        if tied is not None and memory not in tied:
            lines.append(f"    assume (gold.{name} == gate.{name});\n")
        elif name in relations:
            # A relation is a register of gold, or an expression written
            # over gold's signals
            relation = relations[name]
            condition = relation if relation.startswith("(") else f"gold.{relation}"
            lines.append(f"    assert (!{condition} || gold.{name} == gate.{name});\n")
            lines.append(f"    cover (gold.{name} != gate.{name});\n")
        else:
            lines.append(f"    assert (gold.{name} == gate.{name});\n")
    lines += ["  end\n", "end\n"]
    path.write_text("".join(lines))


def prove_miter(row, wall):
    top, files, harness, relations = MITERS[row["id"]]
    folder = mutated_copy(row)
    if folder is None:
        return "line gone"

    # The mutated top takes its own name so that both copies share the
    # unchanged submodules
    text, renamed = re.subn(rf"^module {top} ", f"module {top}_gate ",
                            (folder / "gate" / row["file"]).read_text(), flags=re.MULTILINE)
    if renamed != 1 or row["file"] != f"rtl/{top}.v":
        return "fault not in the top module"
    (folder / f"{top}_gate.v").write_text(text)

    registers, words = list_state(top, files, folder)
    missing = set(relations) - set(registers)
    if missing:
        return f"no register {', '.join(sorted(missing))}"
    tied = None
    if row["id"] in TIED:
        changed = re.match(r"\s*(\w+)", row["old"]).group(1)
        if changed not in registers:
            return f"no register {changed}"
        tied = fanout(top, folder, registers, changed)
    write_state(registers, words, relations, folder / "miter_state.svh", tied)

    name = pathlib.Path(harness).stem
    engine = "smtbmc --nomem bitwuzla" if row["id"] in FLAT_MEMORIES else "smtbmc bitwuzla"
    sources = [pathlib.Path(path).name for path in files]
    config = (f"[tasks]\nprove\ncover\n\n"
              f"[options]\nprove: mode prove\nprove: depth {MITER_DEPTHS.get(row['id'], MITER_DEPTH)}\n"
              f"cover: mode cover\ncover: depth {MITER_COVER_DEPTH}\n\n"
              f"[engines]\nprove: {engine}\ncover: {engine}\n\n"
              f"[script]\nread_slang --top {name} {name}.sv {' '.join(sources)} {top}_gate.v\n"
              f"prep -top {name}\n\n"
              f"[files]\n{ROOT / harness}\n{ROOT / 'dv/formal/miter_reset.svh'}\n"
              f"{folder / 'miter_state.svh'}\n{folder / (top + '_gate.v')}\n" +
              "".join(f"{ROOT / path}\n" for path in files + ["rtl/kp_defs.vh"]))
    (folder / "miter.sby").write_text(config)
    try:
        result = subprocess.run(["mk/formal_run.sh", "sby", str(wall), str(folder / "miter.sby"),
                                 str(folder / "miter")], cwd=ROOT, capture_output=True, text=True,
                                timeout=2 * wall + 60, check=False)
    except subprocess.TimeoutExpired:
        return "time-out"
    (folder / "miter.txt").write_text(result.stdout)
    if result.returncode != 0:
        return "not proved: " + "; ".join(result.stdout.split("\n")[:2])
    if tied is not None:
        return (f"equivalent ({len(tied)} registers of the fan-out proved, the other "
                f"{len(registers) + len(words) - len(tied)} tied, k-induction from reset)")
    return (f"equivalent ({len(registers)} registers and {len(words)} memory words matched, "
            f"k-induction from reset)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", default=",".join(list(UNITS) + list(MITERS)),
                        help="rows to prove, such as M027,M036")
    parser.add_argument("--wall", type=int, default=1200, help="wall-clock limit of one proof")
    arguments = parser.parse_args()

    wanted = arguments.ids.split(",")
    chosen = [row for row in run.rows() if row["id"] in wanted]
    unknown = set(wanted) - set(UNITS) - set(MITERS)
    if unknown or len(chosen) != len(wanted):
        print(f"no proof set up for {', '.join(sorted(unknown)) or 'a missing row'}")
        return 1

    failed = 0
    for row in chosen:
        outcome = prove_miter(row, arguments.wall) if row["id"] in MITERS else prove(row, arguments.wall)
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}: {outcome}")
        failed += not outcome.startswith("equivalent")
    print(f"{len(chosen) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
