#!/usr/bin/env python3
# =============================================================================
# gates_case.py : gate-level step inputs and result check
# =============================================================================
import argparse
import pathlib
import re
import sys

import vmd_env
from test_top_corners import ATOMS, water_slots
from vmd_model import image, model, scenario

SEED       = 21
STEP_PAIRS = 48
RING_SIZE  = 64
BEAT_BYTES = image.BEAT_BYTES
IRQ_ENABLE = model.IRQ_FENCE | model.IRQ_ERROR | model.IRQ_ABORT
RESET_CASE = "reset_from_unknown"
STEP_CASE  = "short_step"


class Case:
    """Loads, one RUN_PAIRS, STORE_FORCES and FENCE on a short water list."""

    def __init__(self):
        self.memory = image.MemoryImage()
        self.model = model.VmdModel(self.memory, "small")
        self.alloc = image.Allocator(base=0x4000_0000)
        self.writes = []

        box, nlist, table_set = vmd_env.water_case(ATOMS, SEED)
        lists = vmd_env.leading_lists(nlist, STEP_PAIRS)
        self.npairs = lists.npairs

        # Inputs in memory
        descs = [image.load_atoms(scenario.write_atoms(self.memory, self.alloc, box.frac, box.types,
                                                       box.charges), box.count)]
        for slot, segments in sorted(water_slots(table_set).items()):
            descs.append(image.load_table(slot, scenario.write_slot(self.memory, self.alloc, segments)))
        descs.append(image.load_types(scenario.write_types(self.memory, self.alloc, box.type_entries()),
                                      box.ntypes))
        address, count, pairs = scenario.write_list(self.memory, self.alloc, lists)
        descs.append(image.run_pairs(address, count, pairs))
        self.store = self.alloc.alloc(scenario.store_size(box.count))
        descs += [image.store_forces(self.store), image.fence(True)]
        ring_base = self.alloc.alloc(RING_SIZE * image.DESC_BYTES, align=4096)
        tail, _ = scenario.Ring(self.memory, ring_base, RING_SIZE).put(descs)
        self.inputs = sorted(self.memory.pages)

        # Register writes, the doorbell last
        self.write("IRQ_ENABLE", IRQ_ENABLE)
        self.write("CUTOFF2", scenario.DEFAULT_CUTOFF2)
        self.write("FLOOR2", 0)
        self.write("CLASS_MAP", scenario.DEFAULT_CLASS_MAP)
        for axis, name in enumerate(("BOX_X", "BOX_Y", "BOX_Z")):
            self.write(name, box.box_reg[axis])
        self.write("RING_BASE_LO", ring_base & 0xFFFFFFFF)
        self.write("RING_BASE_HI", ring_base >> 32)
        self.write("RING_SIZE", RING_SIZE)
        self.write("RING_TAIL", tail)
        if self.model.err_cause != 0:
            raise RuntimeError("model stopped: %s" % model.CAUSE_NAMES[self.model.err_cause])
        self.result = self.model.stores[-1]

    def write(self, name, value):
        self.writes.append((model.OFFSET[name], value))
        answer = self.model.write(model.OFFSET[name], value)
        if answer != "OKAY":
            raise RuntimeError("model answered %s to %s" % (answer, name))

    def store_beats(self):
        first = self.result.address
        last = self.result.trailer_address + image.TRAILER_BYTES
        return first, (last - first) // BEAT_BYTES


# -----------------------------------------------------------------------------
# Files for the testbench
# -----------------------------------------------------------------------------
def beat_line(address, data):
    return "%016x %0128x" % (address, int.from_bytes(data, "little"))


def write_inputs(case, folder):
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "memory.hex", "w") as out:
        for page in case.inputs:
            for offset in range(0, image.PAGE, BEAT_BYTES):
                address = page * image.PAGE + offset
                data = case.memory.read(address, BEAT_BYTES)
                if any(data):
                    out.write(beat_line(address, data) + "\n")
    with open(folder / "registers.hex", "w") as out:
        for offset, value in case.writes:
            out.write("%03x %08x\n" % (offset, value))
    first, count = case.store_beats()
    (folder / "store.hex").write_text("%016x %08x\n" % (first, count))


# -----------------------------------------------------------------------------
# Check of the testbench log and the stored beats
# -----------------------------------------------------------------------------
def read_dump(path):
    memory = image.MemoryImage()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"([0-9a-f]{16}) ([0-9a-fx]{128})", line.strip())
        if not match:
            raise ValueError("%s:%d: unparsed line" % (path, number))
        if "x" in match.group(2):
            raise ValueError("%s:%d: unknown bits in a stored beat" % (path, number))
        memory.write(int(match.group(1), 16), int(match.group(2), 16).to_bytes(BEAT_BYTES, "little"))
    return memory


def check_step(case, folder):
    dump = read_dump(folder / "dump.hex")
    for address, data, _ in case.result.expected_bytes():
        got = dump.read(address, len(data))
        if got != data:
            return "bytes at 0x%x differ from the model: got %s expected %s" % (address, got.hex(), data.hex())
    if not case.result.forces.any():
        return "the model stored no force, so the case checks nothing"
    return None


def check(case, folder):
    log = (folder / "sim.log").read_text() if (folder / "sim.log").is_file() else ""
    verdicts = {}
    for name in (RESET_CASE, STEP_CASE):
        lines = re.findall(r"^CASE %s (pass|fail)(.*)$" % name, log, re.M)
        if len(lines) != 1:
            verdicts[name] = ("fail", "the testbench gave %d verdicts" % len(lines))
        else:
            verdicts[name] = (lines[0][0], lines[0][1].strip())
    if verdicts[STEP_CASE][0] == "pass":
        try:
            problem = check_step(case, folder)
        except (OSError, ValueError) as error:
            problem = str(error)
        if problem:
            verdicts[STEP_CASE] = ("fail", problem)
    for name, (verdict, detail) in verdicts.items():
        print("%-20s %s %s" % (name, verdict, detail))
    return 0 if all(verdict == "pass" for verdict, _ in verdicts.values()) else 1


def main():
    parser = argparse.ArgumentParser(description="Gate-level step inputs and result check.")
    parser.add_argument("action", choices=("inputs", "check"))
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()
    case = Case()
    if args.action == "inputs":
        write_inputs(case, args.folder)
        print("%d pairs, %d register writes, %d stored beats" % (case.npairs, len(case.writes),
                                                                case.store_beats()[1]))
        return 0
    return check(case, args.folder)


if __name__ == "__main__":
    sys.exit(main())
