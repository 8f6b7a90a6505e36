# =============================================================================
# test_gather_sched.py : gather scheduler against a scoreboard from the spec
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from vmd_model.defs import read_defs


D = read_defs()
ENT_W = D["ENT_W"]
META_W = D["META_W"]
WINDOW = D["WINDOW"]
CREDITS = D["CREDITS"]
ITOT_DEPTH = D["ITOT_DEPTH"]
GATHER_LAT = D["GATHER_LAT"]
PIPE_LAT = D["PIPE_LAT"]
JFIFO_DEPTH = D["JFIFO_DEPTH"]
JFIFO_CNT_W = D["JFIFO_CNT_W"]
POP_W = D["POP_W"]
ROW_W = D["ROW_W"]
ATOM_W = D["ATOM_W"]
QUIET = PIPE_LAT + 4
ACCEPT_TO_ISSUE = GATHER_LAT + 1


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# =============================================================================
# Lists and entries
# =============================================================================
class Entry:
    def __init__(self, lst, index, atom, cls, is_i, last):
        self.lst = lst
        self.index = index
        self.atom = atom
        self.cls = cls
        self.is_i = is_i
        self.last = last
        self.popped_at = None
        self.accepted_at = None
        self.discarded = False

    def word(self):
        value = self.atom << D["ENT_ATOM_LSB"]
        value |= self.cls << D["ENT_CLASS_LSB"]
        value |= int(self.is_i) << D["ENT_IS_I_BIT"]
        value |= int(self.last) << D["ENT_LAST_BIT"]
        value |= self.lst.ltag << D["ENT_LTAG_BIT"]
        value |= self.lst.rtag << D["ENT_RTAG_BIT"]
        return value

    def key(self):
        return (self.atom, self.cls, self.is_i, self.lst.ltag, self.lst.rtag)


class List:
    def __init__(self, ident, pipe, i_atom, js, rtag):
        self.ident = ident
        self.pipe = pipe
        self.i_atom = i_atom
        self.js = js
        self.rtag = rtag
        self.ltag = None
        self.entries = []
        self.opened_at = None
        self.ends = 0
        self.end_by_bubble = False
        self.end_on_last = None
        self.unissued = 0

    def build(self, ltag):
        self.ltag = ltag
        self.entries = [Entry(self, 0, self.i_atom, 0, True, False)]
        for k, (atom, cls) in enumerate(self.js):
            self.entries.append(Entry(self, k + 1, atom, cls, False, k == len(self.js) - 1))
        self.unissued = len(self.entries)


class Run:
    def __init__(self, tag, lists):
        self.tag = tag
        self.lists = lists
        self.written = 0
        self.accepted = False
        self.stream_done = False
        self.done_at = None
        self.complete_at = None
        self.accept_cycle = None
        self.flushed = False


# =============================================================================
# Bench
# =============================================================================
class Ports:
    """The signals of one scheduler instance of the test top."""

    SHARED = ("clk", "rst_n", "_log")

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        if name in self.SHARED:
            return getattr(self._dut, name)
        return getattr(self._dut, self._prefix + name)


class Bench:
    def __init__(self, dut, seed, name, prefix=""):
        self.top = dut
        self.dut = Ports(dut, prefix)
        self.other = Ports(dut, "" if prefix else "large_")
        dut = self.dut
        self.rng = random.Random(seed)
        self.name = name
        self.pipes = len(dut.issue_valid)
        self.banks = len(dut.gather_valid)
        self.pipe_idx_w = len(dut.gather_pipe) // self.banks
        self.wait_bound = self.pipes
        self.cycle = 0
        self.errors = []

        # Environment knobs
        self.seg_min = 1
        self.seg_max = 32
        self.write_stall = 0.0
        self.itot_stall = 0.2
        self.return_delay = (1, 6)
        self.deal = "given"

        self.clear_state()

    def clear_state(self):
        p = self.pipes
        self.stats = {
            "pairs": 0,
            "i_reads": 0,
            "bubbles": 0,
            "end_not_last": 0,
            "two_open": 0,
            "bubble_pairs": 0,
            "max_wait": 0,
            "max_i_returns": 0,
            "evt_empty": 0,
        }
        self.seq = [0] * p
        self.out_of_order = [dict() for _ in range(p)]
        self.all_runs = []
        self.fifos = [deque() for _ in range(p)]
        self.windows = [[] for _ in range(p)]
        self.prefix_accept = [-1] * p
        self.parity = [0] * p
        self.open_lists = [[] for _ in range(p)]
        self.last_bubble = [None] * p
        self.in_flight = [0] * p
        self.itot_fifo = [deque() for _ in range(p)]
        self.returns = [deque() for _ in range(self.banks)]
        self.taken = [0] * self.banks
        self.bank_returns = [0] * self.banks
        self.runs = deque()
        self.run_active = None
        self.run_tag_next = 0
        self.runs_live = {0: None, 1: None}
        self.pending_lists = deque()
        self.all_lists = []
        self.gathers = {}
        self.last_issue = -(10**9)
        self.drain = False
        self.drain_at = None
        self.drain_end = None
        self.drain_discarded = False
        self.busy_expect = [None, None]
        self.evt_log = {}

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        if len(self.errors) > 20:
            raise AssertionError("\n".join(self.errors))

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def add_run(self, lists):
        """lists: (pipe or None, i_atom, [(j, class)]) in list order."""
        self.runs.append(lists)

    async def start(self, clock):
        if clock:
            Clock(self.dut.clk, 2500, unit="ps").start()
        else:
            await FallingEdge(self.dut.clk)
        self.drive_idle(self.other)
        self.drive_idle(self.dut)
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    @staticmethod
    def drive_idle(dut):
        dut.fifo_count.value = 0
        dut.fifo_head.value = 0
        dut.run_accept.value = 0
        dut.tag_written.value = 0
        dut.tag_stream_done.value = 0
        dut.credit_return.value = 0
        dut.itot_pop.value = 0
        dut.drain.value = 0

    def start_run(self, tag_busy):
        """The engine's part: start the next run when its tag is free."""
        if self.run_active is not None or not self.runs:
            return 0
        tag = self.run_tag_next
        if (tag_busy >> tag) & 1:
            return 0
        spec = self.runs.popleft()
        lists = []
        for pipe, i_atom, js in spec:
            lst = List(len(self.all_lists), pipe, i_atom, js, tag)
            self.all_lists.append(lst)
            lists.append(lst)
        run = Run(tag, lists)
        run.accept_cycle = self.cycle
        self.all_runs.append(run)
        self.run_active = run
        self.runs_live[tag] = run
        self.run_tag_next ^= 1
        self.pending_lists.extend(lists)
        self.busy_expect[tag] = None
        return 1 << tag

    def stream(self):
        """One segment of the current list into its FIFO, as the streamer does."""
        written = [[] for _ in range(self.pipes)]
        if self.drain or not self.pending_lists:
            return written
        if self.rng.random() < self.write_stall:
            return written
        lst = self.pending_lists[0]
        if not lst.js:
            self.pending_lists.popleft()
            self.finish_list_write(lst)
            return written
        if lst.ltag is None:
            if lst.pipe is None:
                counts = [len(f) for f in self.fifos]
                lst.pipe = counts.index(min(counts))
            lst.build(self.parity[lst.pipe])
            self.parity[lst.pipe] ^= 1
            lst.written = 0
        fifo = self.fifos[lst.pipe]
        take = min(self.rng.randint(self.seg_min, self.seg_max), len(lst.entries) - lst.written)
        if len(fifo) + take > JFIFO_DEPTH:
            return written
        written[lst.pipe] = lst.entries[lst.written:lst.written + take]
        lst.written += take
        self.run_active.written += take
        if lst.written == len(lst.entries):
            self.pending_lists.popleft()
            self.finish_list_write(lst)
        return written

    def finish_list_write(self, lst):
        run = self.run_active
        if lst is run.lists[-1]:
            run.stream_done = True
            self.run_active = None

    # -------------------------------------------------------------------------
    # Scatter: i totals and credit returns
    # -------------------------------------------------------------------------
    def scatter(self):
        itot_pop = 0
        credit = 0
        heads = {}
        for p in range(self.pipes):
            fifo = self.itot_fifo[p]
            if fifo and fifo[0][0] <= self.cycle:
                heads.setdefault(fifo[0][1], []).append(p)
        for bank, pipes in heads.items():
            if self.rng.random() < self.itot_stall:
                continue
            p = self.rng.choice(pipes)
            self.itot_fifo[p].popleft()
            self.in_flight[p] -= 1
            itot_pop |= 1 << p
            self.returns[bank].append(self.cycle + self.rng.randint(*self.return_delay))
        for b in range(self.banks):
            if self.returns[b] and self.returns[b][0] <= self.cycle:
                self.returns[b].popleft()
                credit |= 1 << b
        return itot_pop, credit

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, drain=None, reset=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if drain is not None and drain != self.drain:
            self.drain = drain
            if drain:
                self.drain_at = self.cycle
                self.drain_discarded = False
                for fifo in self.fifos:
                    for e in fifo:
                        e.discarded = True
                    fifo.clear()
                self.pending_lists.clear()
                self.runs.clear()
                self.run_active = None
                for t in (0, 1):
                    if self.runs_live[t] is not None:
                        self.runs_live[t].flushed = True
                    self.runs_live[t] = None
            else:
                self.drain_end = self.cycle

        # Inputs of this cycle, seen by the design at the next rising edge
        count_bus = 0
        head_bus = 0
        for p in range(self.pipes):
            fifo = self.fifos[p]
            count_bus |= len(fifo) << (p * JFIFO_CNT_W)
            for k in range(WINDOW):
                word = fifo[k].word() if k < len(fifo) else self.rng.getrandbits(ENT_W)
                head_bus |= word << ((p * WINDOW + k) * ENT_W)
        tag_busy_seen = 3 if reset else int(dut.tag_busy.value)
        run_accept = 0 if reset or self.drain else self.start_run(tag_busy_seen)
        tag_written = 0
        stream_done = 0
        for t in (0, 1):
            run = self.runs_live[t]
            if run is not None:
                tag_written |= run.written << (32 * t)
                stream_done |= int(run.stream_done) << t
        itot_pop, credit = (0, 0) if reset else self.scatter()
        written = [[] for _ in range(self.pipes)] if reset else self.stream()
        dut.fifo_count.value = count_bus
        dut.fifo_head.value = head_bus
        dut.run_accept.value = run_accept
        dut.tag_written.value = tag_written
        dut.tag_stream_done.value = stream_done
        dut.itot_pop.value = itot_pop
        dut.credit_return.value = credit
        dut.drain.value = int(self.drain)
        dut.rst_n.value = 0 if reset else 1

        await ReadOnly()
        if reset:
            self.check_reset_outputs()
        else:
            self.check_cycle(credit, itot_pop)
        for b in range(self.banks):
            if (credit >> b) & 1:
                self.bank_returns[b] += 1
                self.taken[b] -= 1
                if self.taken[b] < 0:
                    self.error(f"credit returned to bank {b} with none taken")

        # FIFO writes land at the end of the cycle
        for p in range(self.pipes):
            self.fifos[p].extend(written[p])

    def check_reset_outputs(self):
        dut = self.dut
        if self.reset_cycles > 0:
            for name in ("gather_valid", "issue_valid", "fifo_pop", "evt_issue", "sched_idle"):
                if int(getattr(dut, name).value) != 0:
                    self.error(f"{name} asserted in reset")
        self.reset_cycles += 1

    # -------------------------------------------------------------------------
    # Checks of one cycle
    # -------------------------------------------------------------------------
    def check_cycle(self, credit, itot_pop):
        dut = self.dut
        now = self.cycle
        pops = int(dut.fifo_pop.value)
        gv = int(dut.gather_valid.value)
        grow = int(dut.gather_row.value)
        gpipe = int(dut.gather_pipe.value)
        iv = int(dut.issue_valid.value)
        meta_bus = int(dut.issue_meta.value)
        idle = int(dut.sched_idle.value)
        busy = int(dut.tag_busy.value)
        done = int(dut.tag_issue_done.value)
        evt_issue = int(dut.evt_issue.value)
        evt_empty = int(dut.evt_stall_empty.value)

        # Grants: one per bank by construction, one per pipeline checked here
        grants = {}
        for b in range(self.banks):
            if (gv >> b) & 1:
                p = bits(gpipe, b * self.pipe_idx_w, self.pipe_idx_w)
                if p >= self.pipes:
                    self.error(f"bank {b} granted to pipeline {p}")
                if p in grants:
                    self.error(f"pipeline {p} granted by banks {grants[p][0]} and {b}")
                grants[p] = (b, bits(grow, b * ROW_W, ROW_W))
        self.gathers[now] = grants
        if self.drain and grants and now > self.drain_at:
            self.error("bank read during drain")

        # Issues
        for p in range(self.pipes):
            if (iv >> p) & 1:
                self.check_issue(p, bits(meta_bus, p * META_W, META_W))
        stale = self.gathers.pop(now - GATHER_LAT, {})
        for p in stale:
            self.error(f"bank read for pipeline {p} at cycle {now - GATHER_LAT} never issued")
        self.check_idle(idle)
        if iv:
            self.last_issue = now

        # Pops move FIFO heads into the window at the end of the cycle
        for p in range(self.pipes):
            n = bits(pops, p * POP_W, POP_W)
            if n > min(WINDOW, len(self.fifos[p])):
                self.error(f"pipeline {p} pops {n} of {len(self.fifos[p])}")
                n = min(WINDOW, len(self.fifos[p]))
            if n and self.drain:
                self.error(f"pipeline {p} pops during drain")
            for _ in range(n):
                e = self.fifos[p].popleft()
                e.popped_at = now
                e.seq = self.seq[p]
                self.seq[p] += 1
                self.windows[p].append(e)
            if len(self.windows[p]) > WINDOW + ACCEPT_TO_ISSUE:
                self.error(f"pipeline {p} holds {len(self.windows[p])} entries")

        self.evt_log[now] = (evt_issue, evt_empty)

        # Drain: entries not accepted before the drain are dropped once every
        # earlier accept has come out
        if self.drain and not self.drain_discarded and now >= self.drain_at + ACCEPT_TO_ISSUE:
            for p in range(self.pipes):
                for e in self.windows[p]:
                    e.discarded = True
                    e.lst.unissued -= 1
                self.windows[p] = []
            self.drain_discarded = True

        self.check_tags(busy, done)

    def check_issue(self, p, meta):
        now = self.cycle
        accept = now - ACCEPT_TO_ISSUE
        bubble = (meta >> D["META_BUBBLE_BIT"]) & 1
        end = (meta >> D["META_LIST_END_BIT"]) & 1
        ltag = (meta >> D["ENT_LTAG_BIT"]) & 1
        rtag = (meta >> D["ENT_RTAG_BIT"]) & 1
        grant = self.gathers.get(now - GATHER_LAT, {}).pop(p, None)
        if bubble:
            self.stats["bubbles"] += 1
            if self.last_bubble[p] == now - 1:
                self.stats["bubble_pairs"] += 1
            self.last_bubble[p] = now
            if grant is not None:
                self.error(f"bubble on pipeline {p} read bank {grant[0]}")
            if self.drain_at is None or accept < self.drain_at or not self.drain:
                self.error(f"bubble on pipeline {p} outside a drain")
            if not end:
                self.error(f"bubble on pipeline {p} without the list-end mark")
            opened = self.open_lists[p]
            if not opened:
                self.error(f"bubble on pipeline {p} with no open list")
                return
            lst = opened[0]
            if lst.ltag != ltag or lst.rtag != rtag:
                self.error(
                    f"bubble on pipeline {p} tags {ltag}/{rtag}, oldest open list {lst.ident} has {lst.ltag}/{lst.rtag}"
                )
            self.close_list(p, lst, now, bubble=True)
            return

        atom = bits(meta, D["ENT_ATOM_LSB"], ATOM_W)
        cls = bits(meta, D["ENT_CLASS_LSB"], 2)
        is_i = (meta >> D["ENT_IS_I_BIT"]) & 1
        key = (atom, cls, bool(is_i), ltag, rtag)
        window = self.windows[p]
        match = None
        for k, e in enumerate(window):
            if e.popped_at < accept and e.key() == key:
                match = k
                break
        if match is None:
            self.error(f"pipeline {p} issued {key} that is not in its window")
            return
        e = window.pop(match)
        e.accepted_at = accept
        lst = e.lst
        lst.unissued -= 1
        if self.drain_at is not None and self.drain and accept >= self.drain_at:
            self.error(f"pipeline {p} issued an entry during drain")

        # Bank read of this entry
        if grant is None:
            self.error(f"pipeline {p} issued atom {atom} without a bank read")
        elif grant != (atom % self.banks, atom // self.banks):
            self.error(f"pipeline {p} atom {atom} read bank/row {grant}")

        # Window exactness: the entry was among the oldest WINDOW unissued
        older = sum(1 for x in window[:match] if x.popped_at < accept)
        if older >= WINDOW:
            self.error(f"pipeline {p} issued an entry {older} places deep")

        # Slot-0 wait bound, for j entries and outside drains. Every entry
        # older than a head entry has issued, out of order or not.
        if match == 0:
            older = [a for seq, a in self.out_of_order[p].items() if seq < e.seq]
            prefix = max([self.prefix_accept[p]] + older)
            if not is_i and lst.opened_at is not None and self.drain_at is None:
                since = max(e.popped_at + 1, lst.opened_at + 1, prefix + 1)
                wait = accept - since + 1
                self.stats["max_wait"] = max(self.stats["max_wait"], wait)
                if wait > self.wait_bound:
                    self.error(f"pipeline {p} oldest entry waited {wait} cycles")
            self.prefix_accept[p] = max(prefix, accept)
            head = window[0].seq if window else self.seq[p]
            for seq in [seq for seq in self.out_of_order[p] if seq < head]:
                self.prefix_accept[p] = max(self.prefix_accept[p], self.out_of_order[p].pop(seq))
        else:
            self.out_of_order[p][e.seq] = accept

        if is_i:
            self.stats["i_reads"] += 1
            if end:
                self.error(f"i entry of list {lst.ident} carries the list-end mark")
            if lst.opened_at is not None:
                self.error(f"list {lst.ident} opened twice")
            opened = self.open_lists[p]
            if any(x.ltag == lst.ltag for x in opened):
                self.error(f"list {lst.ident} opened while tag {lst.ltag} is open on pipeline {p}")
            if len(opened) >= 2:
                self.error(f"third open list on pipeline {p}")
            if self.in_flight[p] >= ITOT_DEPTH:
                self.error(f"pipeline {p} opens a list with {self.in_flight[p]} i totals pending")
            bank = lst.i_atom % self.banks
            if self.taken[bank] >= CREDITS:
                self.error(f"bank {bank} credit taken beyond {CREDITS}")
            self.taken[bank] += 1
            lst.opened_at = accept
            opened.append(lst)
            self.in_flight[p] += 1
            if len(opened) == 2:
                self.stats["two_open"] += 1
            returns = self.bank_returns[bank] - getattr(lst, "returns_at_wait", self.bank_returns[bank])
            self.stats["max_i_returns"] = max(self.stats["max_i_returns"], returns)
            if returns > 2 * self.pipes:
                self.error(f"list {lst.ident} waited for {returns} credit returns of bank {bank}")
            return

        self.stats["pairs"] += 1
        if lst.opened_at is None or lst not in self.open_lists[p]:
            self.error(f"pair of list {lst.ident} issued while the list is not open")
            return
        expect_end = lst.unissued == 0
        if end != expect_end:
            self.error(f"list {lst.ident} list-end mark {end}, expected {int(expect_end)}")
        if end:
            lst.end_on_last = e.last
            if not e.last:
                self.stats["end_not_last"] += 1
            self.close_list(p, lst, now, bubble=False)

    def close_list(self, p, lst, now, bubble):
        lst.ends += 1
        lst.end_by_bubble = bubble
        self.open_lists[p].remove(lst)
        self.itot_fifo[p].append((now + PIPE_LAT, lst.i_atom % self.banks))
        if len(self.itot_fifo[p]) > ITOT_DEPTH:
            self.error(f"i-total FIFO of pipeline {p} holds {len(self.itot_fifo[p])}")

    def note_waits(self):
        """Credit returns are counted from the cycle a list's i can go."""
        for p in range(self.pipes):
            for e in self.windows[p]:
                if e.is_i:
                    lst = e.lst
                    ready = (
                        not any(x.ltag == lst.ltag for x in self.open_lists[p])
                        and self.in_flight[p] < ITOT_DEPTH
                    )
                    if not hasattr(lst, "returns_at_wait") or not ready:
                        lst.returns_at_wait = self.bank_returns[lst.i_atom % self.banks]
                    break

    def check_tags(self, busy, done):
        now = self.cycle
        if self.drain:
            if done != 3:
                self.error(f"tag_issue_done {done} during drain")
            if busy != 3:
                self.error(f"tag_busy {busy} during drain")
            return
        for t in (0, 1):
            run = self.runs_live[t]
            if self.drain_end is not None and (run is None or now <= run.accept_cycle):
                # After a drain both runs are over until a new one is accepted
                if not (done >> t) & 1:
                    self.error(f"tag_issue_done[{t}] low after a drain")
                expect = int(now < self.drain_end + QUIET)
                if ((busy >> t) & 1) != expect:
                    self.error(f"tag_busy[{t}] is {(busy >> t) & 1} after a drain, expected {expect}")
            if run is None or now <= run.accept_cycle:
                continue
            complete = run.stream_done and all(lst.ltag is not None or not lst.js for lst in run.lists)
            complete = complete and all(e.accepted_at is not None for lst in run.lists for e in lst.entries)
            if (done >> t) & 1 and not complete:
                self.error(f"tag_issue_done[{t}] with entries of its run left")
            if complete and run.done_at is None:
                if run.complete_at is None:
                    run.complete_at = now
                if (done >> t) & 1:
                    run.done_at = now
                    self.busy_expect[t] = now + QUIET
                elif now - run.complete_at > 4:
                    self.error(f"tag_issue_done[{t}] late")
            if self.busy_expect[t] is not None:
                expect = int(now < self.busy_expect[t])
                if ((busy >> t) & 1) != expect:
                    self.error(f"tag_busy[{t}] is {(busy >> t) & 1}, expected {expect}")
            elif not ((busy >> t) & 1):
                self.error(f"tag_busy[{t}] low while its run is active")

    def check_idle(self, idle):
        """The idle output is registered, so it tells of the cycle before."""
        held = any(e.popped_at < self.cycle - 1 for w in self.windows for e in w)
        quiet = not held and all(not o for o in self.open_lists)
        quiet = quiet and all(t == 0 for t in self.taken) and self.cycle - self.last_issue > QUIET
        if idle and not quiet:
            self.error("sched_idle while work is left")

    # -------------------------------------------------------------------------
    # Running
    # -------------------------------------------------------------------------
    async def run_until_done(self, limit=30000):
        start = self.cycle
        while True:
            self.note_waits()
            await self.step()
            if not self.runs and self.run_active is None and not self.pending_lists:
                if all(not f for f in self.fifos) and int(self.dut.sched_idle.value):
                    break
            if self.cycle - start > limit:
                self.error("traffic did not finish")
                break
        return self.cycle - start

    async def drain_now(self, limit=5000):
        start = self.cycle
        await self.step(drain=True)
        while not int(self.dut.sched_idle.value) or self.cycle - start < 4:
            self.note_waits()
            await self.step()
            if self.cycle - start > limit:
                self.error("drain did not reach idle")
                break
        await self.step(drain=False)
        for _ in range(QUIET + 1):
            await self.step()
        if int(self.dut.tag_busy.value) != 0:
            self.error("tag_busy still high after the drain")

    async def reset(self, cycles):
        self.clear_state()
        self.reset_cycles = 0
        for _ in range(cycles):
            await self.step(reset=True)

    def finish(self):
        """End-of-test checks over every list and event."""
        for lst in self.all_lists:
            if not lst.js or lst.ltag is None:
                continue
            if lst.opened_at is None:
                if not any(e.discarded for e in lst.entries):
                    self.error(f"list {lst.ident} never opened")
                continue
            if lst.ends != 1:
                self.error(f"list {lst.ident} has {lst.ends} list ends")
            if not lst.end_by_bubble and lst.unissued != 0:
                self.error(f"list {lst.ident} ended with {lst.unissued} entries left")
            for e in lst.entries:
                if e.accepted_at is None and not e.discarded:
                    self.error(f"list {lst.ident} entry {e.index} never issued")
        for b in range(self.banks):
            if self.taken[b]:
                self.error(f"bank {b} ends with {self.taken[b]} credits out")
        for p in range(self.pipes):
            if self.itot_fifo[p] or self.in_flight[p]:
                self.error(f"pipeline {p} ends with i totals pending")

        # Events: pairs issued, and empty windows while a run is active. The
        # design sees an entry from the cycle after its pop until the cycle of
        # its accept.
        evt_pairs = sum(bin(v[0]).count("1") for v in self.evt_log.values())
        if evt_pairs != self.stats["pairs"]:
            self.error(f"evt_issue counted {evt_pairs} pairs of {self.stats['pairs']}")
        if self.drain_at is None and self.evt_log:
            first = min(self.evt_log)
            last = max(self.evt_log)
            delta = [[0] * (last + 2) for _ in range(self.pipes)]
            for lst in self.all_lists:
                for e in lst.entries:
                    if e.popped_at is not None:
                        delta[lst.pipe][e.popped_at + 1] += 1
                        if e.accepted_at is not None:
                            delta[lst.pipe][e.accepted_at + 1] -= 1
            active = [0] * (last + 2)
            for run in self.all_runs:
                end = run.done_at if run.done_at is not None else last
                for c in range(run.accept_cycle + 1, min(end, last) + 1):
                    active[c] = 1
            for p in range(self.pipes):
                held = 0
                for c in range(last):
                    held += delta[p][c]
                    if c + 1 >= first + 1 and c + 1 in self.evt_log:
                        expect = int(held == 0 and active[c])
                        got = (self.evt_log[c + 1][1] >> p) & 1
                        self.stats["evt_empty"] += got
                        if got != expect:
                            self.error(f"evt_stall_empty[{p}] at cycle {c + 1} is {got}, expected {expect}")

        if self.errors:
            raise AssertionError("\n".join(self.errors))
        self.dut._log.info(f"{self.name}: {self.stats}")


# =============================================================================
# Stimulus helpers
# =============================================================================
def random_lists(rng, count, atoms, max_len, banks=None, pipes=None, single=0.1):
    lists = []
    for _ in range(count):
        length = 1 if rng.random() < single else rng.randint(1, max_len)
        js = []
        for _ in range(length):
            j = rng.randrange(atoms)
            if banks is not None:
                j = j - j % banks[0] + banks[1]
                j = min(j, atoms - banks[0] + banks[1])
            js.append((j, rng.randrange(3)))
        pipe = rng.randrange(pipes) if pipes else None
        lists.append((pipe, rng.randrange(atoms), js))
    return lists


def steady_rate(bench):
    """Pairs per pipeline-cycle from the first issue until a pipeline runs dry."""
    ends = []
    for p in range(bench.pipes):
        ends.append(max(e.accepted_at for lst in bench.all_lists if lst.pipe == p for e in lst.entries))
    first = min(e.accepted_at for lst in bench.all_lists for e in lst.entries)
    last = min(ends)
    pairs = sum(
        1
        for lst in bench.all_lists
        for e in lst.entries
        if not e.is_i and first <= e.accepted_at <= last
    )
    return pairs / (bench.pipes * (last - first + 1)), last - first + 1


def long_lists(bench, count):
    rng = bench.rng
    lists = []
    for _ in range(count):
        js = [(rng.randrange(atom_limit(bench)), 0) for _ in range(rng.randint(60, 140))]
        lists.append((None, rng.randrange(atom_limit(bench)), js))
    return lists


def atom_limit(bench):
    return bench.banks * (1 << ROW_W)


async def new_bench(dut, seed, name, clock=True, prefix=""):
    bench = Bench(dut, seed, name, prefix)
    await bench.start(clock)
    return bench


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def random_traffic(dut):
    """Random lists over two runs, random segments, stalls and credit delays."""
    for seed in (1, 2, 3):
        bench = await new_bench(dut, seed, f"random seed {seed}", clock=seed == 1)
        rng = bench.rng
        bench.seg_max = rng.choice([4, 16, 32])
        bench.write_stall = rng.choice([0.0, 0.3])
        bench.itot_stall = rng.choice([0.0, 0.5])
        bench.return_delay = (1, rng.choice([3, 20]))
        for _ in range(3):
            bench.add_run(random_lists(rng, 60, atom_limit(bench), 24))
        await bench.run_until_done()
        bench.finish()


@cocotb.test()
async def one_bank(dut):
    """Every j in one bank."""
    bench = await new_bench(dut, 11, "one bank")
    rng = bench.rng
    bench.add_run(random_lists(rng, 40, atom_limit(bench), 20, banks=(bench.banks, 3)))
    await bench.run_until_done()
    bench.finish()


@cocotb.test()
async def same_j_all_pipes(dut):
    """The same j in consecutive pairs on every pipeline."""
    bench = await new_bench(dut, 12, "same j")
    rng = bench.rng
    lists = []
    for _ in range(6):
        j = rng.randrange(atom_limit(bench))
        for p in range(bench.pipes):
            lists.append((p, rng.randrange(atom_limit(bench)), [(j, 0)] * rng.randint(5, 20)))
    bench.add_run(lists)
    await bench.run_until_done()
    bench.finish()


@cocotb.test()
async def empty_window_stretches(dut):
    """Lists trickle in with long gaps, so the windows run dry."""
    bench = await new_bench(dut, 13, "empty windows")
    rng = bench.rng
    bench.seg_max = 2
    bench.write_stall = 0.9
    bench.add_run(random_lists(rng, 30, atom_limit(bench), 6))
    await bench.run_until_done()
    bench.finish()
    if bench.stats["evt_empty"] == 0:
        raise AssertionError("no empty-window cycles were seen")


@cocotb.test()
async def final_entry_first(dut):
    """Lists whose final entry issues first carry the mark on the last pair."""
    bench = await new_bench(dut, 14, "final entry first")
    banks = bench.banks
    rng = bench.rng

    # List i=40 with j = 100, 37, 64, repeated, while the other pipelines keep
    # the banks of 100 and 37 busy, so that 64 goes first
    busy = [100 % banks, 37 % banks]
    lists = []
    for p in range(1, bench.pipes):
        for _ in range(3):
            js = [(rng.randrange(64) * banks + busy[k % 2], 0) for k in range(40)]
            lists.append((p, 200 + p, js))
    lists.append((0, 41, [(rng.randrange(64) * banks + 2, 0) for k in range(20)]))
    lists += [(0, 40, [(100, 0), (37, 0), (64, 0)])] * 10
    for _ in range(10):
        js = [(rng.randrange(64) * banks + busy[k % 2], 0) for k in range(3)]
        lists.append((0, rng.randrange(512), js + [(rng.randrange(64) * banks + 2, 0)]))
    bench.add_run(lists)
    await bench.run_until_done()
    bench.finish()
    dr7 = [lst for lst in bench.all_lists if lst.i_atom == 40]
    early = sum(1 for lst in dr7 if not lst.end_on_last)
    dut._log.info(f"list i=40 ended on an earlier entry than 64 in {early} of {len(dr7)} copies")
    if early == 0:
        raise AssertionError("the final entry of list i=40 never issued first")


@cocotb.test()
async def one_entry_lists(dut):
    """One-entry lists A, B, C, D back to back on one pipeline."""
    bench = await new_bench(dut, 15, "one-entry lists")
    rng = bench.rng
    bench.return_delay = (1, 2)
    bench.itot_stall = 0.0

    # The other pipelines crowd bank 1, where every j of pipeline 0 lives, so
    # that the next list's i read often goes ahead of the open list's pair.
    crowd = [(rng.randrange(512) * bench.banks + 1, 0) for _ in range(30)]
    lists = [(p, 8 * p + 2, crowd) for p in range(1, bench.pipes)] * 3
    for _ in range(64):
        lists.append((0, rng.randrange(atom_limit(bench)), [(rng.randrange(512) * bench.banks + 1, 0)]))
    rng.shuffle(lists)
    bench.add_run(lists)
    await bench.run_until_done()
    bench.finish()
    if bench.stats["two_open"] == 0:
        raise AssertionError("two lists were never open at once")


@cocotb.test()
async def credit_starvation(dut):
    """Many lists with i in bank 0 on every pipeline, slow credit returns."""
    bench = await new_bench(dut, 16, "credit starvation")
    rng = bench.rng
    bench.return_delay = (20, 60)
    bench.itot_stall = 0.3
    lists = []
    for k in range(16 * bench.pipes):
        i_atom = rng.randrange(64) * bench.banks
        js = [(rng.randrange(atom_limit(bench)), 0) for _ in range(rng.randint(1, 6))]
        lists.append((k % bench.pipes, i_atom, js))
    bench.add_run(lists)
    await bench.run_until_done()
    bench.finish()


@cocotb.test()
async def drain_with_open_lists(dut):
    """A drain in the middle of traffic closes every open list with a bubble."""
    for seed in (21, 22, 23):
        bench = await new_bench(dut, seed, f"drain seed {seed}", clock=seed == 21)
        rng = bench.rng
        bench.return_delay = (1, 10)
        bench.add_run(random_lists(rng, 80, atom_limit(bench), 30))
        for _ in range(rng.randint(60, 300)):
            bench.note_waits()
            await bench.step()
        opened = sum(len(o) for o in bench.open_lists)
        await bench.drain_now()
        if bench.stats["bubbles"] == 0 and opened:
            raise AssertionError("no bubble for the open lists")
        bench.add_run(random_lists(rng, 30, atom_limit(bench), 20))
        await bench.run_until_done()
        bench.finish()


@cocotb.test()
async def drain_two_open_lists(dut):
    """A drain while one pipeline holds two open lists closes both, one bubble a cycle."""
    bench = await new_bench(dut, 24, "drain two open")
    rng = bench.rng
    bench.return_delay = (1, 2)
    bench.itot_stall = 0.0
    for _ in range(12):
        # One-entry lists on pipeline 0 wait for the crowded bank 1, so the
        # next list's i read goes ahead and a second list opens
        crowd = [(rng.randrange(512) * bench.banks + 1, 0) for _ in range(30)]
        lists = [(p, 8 * p + 2, crowd) for p in range(1, bench.pipes)] * 3
        for _ in range(64):
            lists.append((0, rng.randrange(atom_limit(bench)), [(rng.randrange(512) * bench.banks + 1, 0)]))
        rng.shuffle(lists)
        bench.add_run(lists)
        for _ in range(3000):
            bench.note_waits()
            await bench.step()
            if any(len(opened) == 2 for opened in bench.open_lists):
                break
        await bench.drain_now()
        if bench.stats["bubble_pairs"]:
            break
    bench.finish()
    if bench.stats["bubble_pairs"] == 0:
        raise AssertionError("no drain met two open lists on one pipeline")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of traffic, then traffic from the first cycle after it."""
    bench = await new_bench(dut, 31, "reset")
    rng = bench.rng
    bench.add_run(random_lists(rng, 80, atom_limit(bench), 30))
    for _ in range(150):
        bench.note_waits()
        await bench.step()
    await bench.reset(3)
    bench.add_run(random_lists(rng, 30, atom_limit(bench), 20))
    await bench.run_until_done()
    bench.finish()


@cocotb.test()
async def issue_rate(dut):
    """Long lists with random banks keep every pipeline near one pair per cycle."""
    bench = await new_bench(dut, 41, "issue rate")
    bench.itot_stall = 0.0
    bench.seg_min = 32
    bench.add_run(long_lists(bench, 12 * bench.pipes))
    await bench.run_until_done()
    rate, cycles = steady_rate(bench)
    bench.finish()
    dut._log.info(f"issue rate {100 * rate:.1f}% over {cycles} cycles")
    if rate < 0.88:
        raise AssertionError(f"issue rate {rate:.3f} below 0.88")

@cocotb.test()
async def large_build(dut):
    """The large build: random traffic, a drain, and the issue rate of long lists."""
    bench = await new_bench(dut, 51, "large random", prefix="large_")
    rng = bench.rng
    bench.return_delay = (1, 12)
    bench.itot_stall = 0.3
    bench.add_run(random_lists(rng, 200, atom_limit(bench), 24))
    bench.add_run(random_lists(rng, 100, atom_limit(bench), 8, single=0.4))
    await bench.run_until_done()
    bench.finish()

    bench = await new_bench(dut, 52, "large drain", clock=False, prefix="large_")
    rng = bench.rng
    bench.add_run(random_lists(rng, 200, atom_limit(bench), 30))
    for _ in range(150):
        bench.note_waits()
        await bench.step()
    await bench.drain_now()
    if bench.stats["bubbles"] == 0:
        raise AssertionError("no bubble in the large drain")
    bench.add_run(random_lists(rng, 60, atom_limit(bench), 20))
    await bench.run_until_done()
    bench.finish()

    bench = await new_bench(dut, 53, "large issue rate", clock=False, prefix="large_")
    bench.itot_stall = 0.0
    bench.seg_min = 32
    bench.add_run(long_lists(bench, 10 * bench.pipes))
    await bench.run_until_done()
    rate, cycles = steady_rate(bench)
    bench.finish()
    dut._log.info(f"large issue rate {100 * rate:.1f}% over {cycles} cycles")
    if rate < 0.88:
        raise AssertionError(f"large issue rate {rate:.3f} below 0.88")
