#!/usr/bin/env python3
# ============================================================================
# sched_cycle_model.py : cycle model of list dealing and gather
# ============================================================================
"""Cycle model of the list streamer, the gather scheduler and the credit loop.

The model runs one RUN_PAIRS of a synthetic water box through a simple DMA,
the streamer's dealing into per-pipeline j FIFOs, and the scheduler's windows,
one-pass bank allocator, credit reservations and open-list limits, and prints
the issue rate of the pipelines.
"""

import argparse
import sys
from collections import deque

import numpy as np

from vmd_model.defs import read_defs


# ----------------------------------------------------------------------------
# Constants of the design
# ----------------------------------------------------------------------------
WINDOW = 8
REFILL_MAX = 8
CREDITS = 4
ITOT_DEPTH = 4
GATHER_LAT = 2
PIPE_LAT = read_defs()["PIPE_LAT"]
JFIFO_DEPTH = 256
WORDS_PER_BEAT = 32
READ_SLOTS = 16
SLOT_BEATS = 16

# i total into the FIFO one cycle after the list end leaves the pipeline, and
# its accumulator write some cycles later
ITOT_POP_DELAY = GATHER_LAT + PIPE_LAT + 2
CREDIT_DELAY = ITOT_POP_DELAY + 4

BUILDS = {
    "large": (16, 32),
    "small": (4, 8),
}

WATER_ATOMS_PER_NM3 = 100.3
OH_BOND_NM = 0.09572
HOH_ANGLE_RAD = np.deg2rad(104.52)


# ----------------------------------------------------------------------------
# Water box and half list
# ----------------------------------------------------------------------------
def water_box(num_atoms, seed):
    """Random water molecules (O, H, H) at water density in a cubic box."""
    rng = np.random.default_rng(seed)
    box = (num_atoms / WATER_ATOMS_PER_NM3) ** (1.0 / 3.0)
    molecules = -(-num_atoms // 3)
    oxygen = rng.uniform(0.0, box, size=(molecules, 3))
    axis = rng.normal(size=(molecules, 3))
    axis /= np.linalg.norm(axis, axis=1, keepdims=True)
    other = rng.normal(size=(molecules, 3))
    other -= np.sum(other * axis, axis=1, keepdims=True) * axis
    other /= np.linalg.norm(other, axis=1, keepdims=True)
    half = HOH_ANGLE_RAD / 2.0
    h1 = oxygen + OH_BOND_NM * (np.cos(half) * axis + np.sin(half) * other)
    h2 = oxygen + OH_BOND_NM * (np.cos(half) * axis - np.sin(half) * other)
    pos = np.stack([oxygen, h1, h2], axis=1).reshape(-1, 3)[:num_atoms]
    return np.mod(pos, box), box


def half_list(pos, box, cutoff):
    """Lists of j > i within the cutoff, minimum image, ascending j."""
    n = len(pos)
    lists = []
    cut2 = cutoff * cutoff
    for i in range(n - 1):
        d = pos[i + 1:] - pos[i]
        d -= box * np.round(d / box)
        r2 = np.einsum("ij,ij->i", d, d)
        lists.append((i, (np.nonzero(r2 < cut2)[0] + i + 1).tolist()))
    lists.append((n - 1, []))
    return lists


def load_lists(num_atoms, cutoff, seed):
    """Water box lists from the project model when present, else our own."""
    try:
        from vmd_model import system  # noqa: PLC0415
    except ImportError:
        pos, box = water_box(num_atoms, seed)
        return half_list(pos, box, cutoff)
    box = system.water_box(atoms=num_atoms, seed=seed)
    nlist = system.half_list(box, cutoff_nm=cutoff)
    return [(int(i), [int(j) for j in js]) for i, js, _ in nlist.lists]


# ----------------------------------------------------------------------------
# DMA and list streamer
# ----------------------------------------------------------------------------
class Entry:
    __slots__ = ("atom", "is_i", "last", "ltag", "bank", "list_bank")

    def __init__(self, atom, is_i, last, ltag, bank, list_bank):
        self.atom = atom
        self.is_i = is_i
        self.last = last
        self.ltag = ltag
        self.bank = bank
        self.list_bank = list_bank


class Dma:
    """16 slots of 1 KB reads, random latency, one beat per cycle."""

    def __init__(self, total_beats, lat_min, lat_max, rng):
        self.total_beats = total_beats
        self.lat_min = lat_min
        self.lat_max = lat_max
        self.rng = rng
        self.next_read = 0
        self.slots_used = 0
        self.reads = deque()
        self.landed = 0
        self.consumed = 0

    def cycle(self, now):
        if self.slots_used < READ_SLOTS and self.next_read * SLOT_BEATS < self.total_beats:
            first = self.next_read * SLOT_BEATS
            beats = min(SLOT_BEATS, self.total_beats - first)
            ready = now + int(self.rng.integers(self.lat_min, self.lat_max + 1))
            self.reads.append([ready, beats])
            self.next_read += 1
            self.slots_used += 1
        # In-order landing is enough here: the streamer reads in list order.
        if self.reads and self.reads[0][0] <= now:
            head = self.reads[0]
            head[1] -= 1
            self.landed += 1
            if head[1] == 0:
                self.reads.popleft()

    def take(self):
        self.consumed += 1
        if self.consumed % SLOT_BEATS == 0 or self.consumed == self.total_beats:
            self.slots_used -= 1


class Streamer:
    """Parses the word stream and deals whole lists to the emptiest FIFO."""

    def __init__(self, lists, num_pipes, num_banks, dma):
        self.num_pipes = num_pipes
        self.num_banks = num_banks
        self.dma = dma
        self.segments = deque()
        word = 0
        list_id = 0
        for i_atom, js in lists:
            length = 2 + len(js)
            items = [("i", i_atom, len(js))] + [("j", j, 0) for j in js]
            pos = 0
            start = word
            while pos < length:
                beat = (start + pos) // WORDS_PER_BEAT
                room = WORDS_PER_BEAT - (start + pos) % WORDS_PER_BEAT
                take = min(room, length - pos)
                self.segments.append((beat, list_id, pos, take, items, len(js)))
                pos += take
            word += length
            list_id += 1
        self.fifos = [deque() for _ in range(num_pipes)]
        self.parity = [0] * num_pipes
        self.list_pipe = {}
        self.written = 0

    def done(self):
        return not self.segments

    def cycle(self):
        if not self.segments:
            return
        beat, list_id, pos, take, items, nj = self.segments[0]
        if beat >= self.dma.landed:
            return
        if nj == 0:
            self._retire(beat)
            return
        if pos == 0:
            counts = [len(f) for f in self.fifos]
            pipe = counts.index(min(counts))
            self.list_pipe[list_id] = pipe
            self.parity[pipe] ^= 1
        pipe = self.list_pipe[list_id]
        ltag = self.parity[pipe]
        new = []
        list_bank = items[0][1] % self.num_banks
        # Header words 0 and 1 become the one i entry.
        for w in range(pos, pos + take):
            if w == 0:
                atom = items[0][1]
                new.append(Entry(atom, True, False, ltag, list_bank, list_bank))
            elif w >= 2:
                atom = items[w - 1][1]
                last = w == nj + 1
                new.append(Entry(atom, False, last, ltag, atom % self.num_banks, list_bank))
        if len(self.fifos[pipe]) + len(new) > JFIFO_DEPTH:
            return
        self.fifos[pipe].extend(new)
        self.written += len(new)
        self._retire(beat)

    def _retire(self, beat):
        self.segments.popleft()
        if not self.segments or self.segments[0][0] != beat:
            self.dma.take()


# ----------------------------------------------------------------------------
# Gather scheduler
# ----------------------------------------------------------------------------
def rr_pick(mask, pointer):
    upper = mask & ~((1 << pointer) - 1)
    pick = upper if upper else mask
    return (pick & -pick).bit_length() - 1


class Scheduler:
    def __init__(self, num_pipes, num_banks, refill, pointer, head_first):
        self.pointer = pointer
        self.head_first = head_first
        self.p = num_pipes
        self.b = num_banks
        self.refill = refill
        self.win = [[] for _ in range(num_pipes)]
        self.tag_open = [[False, False] for _ in range(num_pipes)]
        self.last_seen = [[False, False] for _ in range(num_pipes)]
        self.open_count = [0] * num_pipes
        self.holds = [False] * num_pipes
        self.bank_ptr = [0] * num_banks
        self.resv_ptr = [0] * num_banks
        self.home = [CREDITS] * num_banks
        self.reserved = [0] * num_banks
        self.events = {}
        self.pairs = 0
        self.i_reads = 0
        self.stall_bank = 0
        self.stall_credit = 0
        self.stall_empty = 0
        self.max_wait = 0
        self.head_wait = [0] * num_pipes
        self.list_ends = 0

    def _later(self, when, kind, index):
        self.events.setdefault(when, []).append((kind, index))

    def cycle(self, now, fifos):
        p_count = self.p
        eligible = []
        bank_req = [0] * self.b
        bank_high = [0] * self.b
        for p in range(p_count):
            win = self.win[p]
            elig = []
            for s in range(min(WINDOW, len(win))):
                e = win[s]
                if e.is_i:
                    if (
                        self.holds[p]
                        and self.open_count[p] < ITOT_DEPTH
                        and not self.tag_open[p][e.ltag]
                    ):
                        elig.append(s)
                    break
                elig.append(s)
            eligible.append(elig)
            for s in elig:
                bank_req[win[s].bank] |= 1 << p
            if self.head_first and elig:
                bank_high[win[elig[0]].bank] |= 1 << p
            if not win:
                self.stall_empty += 1
            elif win[0].is_i and not self.holds[p]:
                self.stall_credit += 1

        # One pass: bank grants, then oldest granted entry per pipeline
        granted = [0] * p_count
        grant_of = [-1] * self.b
        for b in range(self.b):
            if bank_req[b]:
                req = bank_high[b] if bank_high[b] else bank_req[b]
                g = rr_pick(req, self.bank_ptr[b])
                grant_of[b] = g
                granted[g] |= 1 << b
        accepted = [-1] * p_count
        for p in range(p_count):
            win = self.win[p]
            for s in eligible[p]:
                if granted[p] >> win[s].bank & 1:
                    accepted[p] = s
                    break
            if eligible[p] and accepted[p] < 0:
                self.stall_bank += 1
            if eligible[p] and eligible[p][0] == 0:
                self.head_wait[p] = self.head_wait[p] + 1 if accepted[p] != 0 else 0
                self.max_wait = max(self.max_wait, self.head_wait[p])
            else:
                self.head_wait[p] = 0
        for b in range(self.b):
            g = grant_of[b]
            if g < 0:
                continue
            taken = accepted[g] >= 0 and self.win[g][accepted[g]].bank == b
            if taken or self.pointer == "grant":
                self.bank_ptr[b] = 0 if g == p_count - 1 else g + 1

        # Credit reservations for the oldest waiting i entry
        resv_req = [0] * self.b
        for p in range(p_count):
            if self.holds[p]:
                continue
            for e in self.win[p]:
                if e.is_i:
                    resv_req[e.bank] |= 1 << p
                    break
        resv_grant = []
        for b in range(self.b):
            if resv_req[b] and self.home[b] > 0:
                g = rr_pick(resv_req[b], self.resv_ptr[b])
                self.resv_ptr[b] = 0 if g == p_count - 1 else g + 1
                resv_grant.append((b, g))

        # Issue
        for p in range(p_count):
            s = accepted[p]
            if s < 0:
                continue
            win = self.win[p]
            e = win[s]
            if e.is_i:
                self.tag_open[p][e.ltag] = True
                self.last_seen[p][e.ltag] = False
                self.open_count[p] += 1
                self.holds[p] = False
                self.reserved[e.bank] -= 1
                self.i_reads += 1
            else:
                self.pairs += 1
                t = e.ltag
                seen = self.last_seen[p][t] or e.last
                others = False
                for k, o in enumerate(win):
                    if o.is_i:
                        break
                    if k != s and o.ltag == t:
                        others = True
                        seen = seen or o.last
                if seen and not others:
                    self.tag_open[p][t] = False
                    self.last_seen[p][t] = False
                    self.list_ends += 1
                    self._later(now + ITOT_POP_DELAY, "pop", p)
                    self._later(now + CREDIT_DELAY, "credit", e.list_bank)
                elif e.last:
                    self.last_seen[p][t] = True
            del win[s]

        for b, g in resv_grant:
            self.home[b] -= 1
            self.reserved[b] += 1
            self.holds[g] = True

        # Refill from the FIFO heads
        for p in range(p_count):
            win = self.win[p]
            # The design pops from the count at the start of the cycle, so a
            # slot freed by this cycle's issue is refilled one cycle later.
            if self.refill == "late":
                room = WINDOW - len(win)
            else:
                room = WINDOW - len(win) - (1 if accepted[p] >= 0 else 0)
            take = min(room, REFILL_MAX, len(fifos[p]))
            for _ in range(take):
                win.append(fifos[p].popleft())

        for kind, index in self.events.pop(now, ()):
            if kind == "pop":
                self.open_count[index] -= 1
            else:
                self.home[index] += 1

    def idle(self):
        return (
            not any(self.win)
            and not self.events
            and all(h == CREDITS for h in self.home)
        )


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def run(lists, num_pipes, num_banks, refill="early", pointer="accept", head_first=True,
        lat=(50, 200), seed=1):
    rng = np.random.default_rng(seed)
    words = sum(2 + len(js) for _, js in lists)
    beats = -(-words // WORDS_PER_BEAT)
    dma = Dma(beats, lat[0], lat[1], rng)
    streamer = Streamer(lists, num_pipes, num_banks, dma)
    sched = Scheduler(num_pipes, num_banks, refill, pointer, head_first)
    total_pairs = sum(len(js) for _, js in lists)
    now = 0
    first_issue = None
    last_issue = 0
    steady_cycles = 0
    steady_pairs = 0
    while True:
        dma.cycle(now)
        before = sched.pairs
        sched.cycle(now, streamer.fifos)
        streamer.cycle()
        issued = sched.pairs - before
        if issued:
            if first_issue is None:
                first_issue = now
            last_issue = now
        if first_issue is not None and not streamer.done():
            steady_cycles += 1
            steady_pairs += issued
        now += 1
        if sched.pairs == total_pairs and sched.idle():
            break
        if now > 50 * total_pairs // num_pipes + 100000:
            raise RuntimeError("cycle model did not finish")
    run_cycles = last_issue + 1
    return {
        "pipes": num_pipes,
        "banks": num_banks,
        "lists": sum(1 for _, js in lists if js),
        "pairs": total_pairs,
        "run_cycles": run_cycles,
        "utilization": total_pairs / (num_pipes * run_cycles),
        "steady_rate": steady_pairs / (num_pipes * max(steady_cycles, 1)),
        "i_share": sched.i_reads / (sched.i_reads + total_pairs),
        "stall_bank": sched.stall_bank / (num_pipes * run_cycles),
        "stall_credit": sched.stall_credit / (num_pipes * run_cycles),
        "stall_empty": sched.stall_empty / (num_pipes * run_cycles),
        "max_head_wait": sched.max_wait,
        "list_ends": sched.list_ends,
        "first_issue": first_issue,
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=["large", "small", "both"], default="both")
    parser.add_argument("--atoms", type=int, default=4096)
    parser.add_argument("--cutoff", type=float, default=0.8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--refill", choices=["early", "late"], default="early",
                        help="pop from the start-of-cycle count, or after the issue")
    parser.add_argument("--pointer", choices=["accept", "grant"], default="accept",
                        help="bank pointer moves on an accepted grant, or on every grant")
    parser.add_argument("--no-head-first", dest="head_first", action="store_false",
                        help="no priority for each pipeline's oldest eligible entry")
    parser.add_argument("--min-rate", type=float, default=0.88)
    args = parser.parse_args(argv)

    lists = load_lists(args.atoms, args.cutoff, args.seed)
    pairs = sum(len(js) for _, js in lists)
    print(f"water box: {args.atoms} atoms, cutoff {args.cutoff} nm, "
          f"{pairs} pairs, {pairs / args.atoms:.1f} per atom")
    builds = ["large", "small"] if args.build == "both" else [args.build]
    status = 0
    for name in builds:
        num_pipes, num_banks = BUILDS[name]
        r = run(lists, num_pipes, num_banks, refill=args.refill,
                pointer=args.pointer, head_first=args.head_first, seed=args.seed)
        print(f"{name:5s} {num_pipes:2d} pipes {num_banks:2d} banks: "
              f"issue rate {100 * r['utilization']:.1f}% over the run "
              f"({r['run_cycles']} cycles), steady {100 * r['steady_rate']:.1f}%, "
              f"bank stall {100 * r['stall_bank']:.1f}%, "
              f"credit stall {100 * r['stall_credit']:.2f}%, "
              f"empty {100 * r['stall_empty']:.1f}%, "
              f"i reads {100 * r['i_share']:.2f}%, "
              f"longest head wait {r['max_head_wait']}")
        if r["list_ends"] != r["lists"]:
            print(f"{name}: {r['list_ends']} list ends for {r['lists']} lists")
            status = 1
        if name == "large" and r["utilization"] < args.min_rate:
            print(f"large build below {100 * args.min_rate:.0f}%")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
