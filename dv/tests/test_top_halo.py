# =============================================================================
# test_top_halo.py : force export cases and the halo test set-up
# =============================================================================

from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import vmd_env
from vmd_model import image, model, scenario
from vmd_model import system as water

ATOMS         = 512
BANKS         = model.BUILDS["small"]["banks"]
SHORT_LISTS   = 24
FORWARD_DEPTH = 6
FORCE_BITS    = 48
FORCE_MASK    = (1 << FORCE_BITS) - 1
FORCE_HIGH    = (1 << (FORCE_BITS - 1)) - 1
FORCE_LOW     = -(1 << (FORCE_BITS - 1))
INDEX_FLAGS   = 1 << 14
LOADED_ATOMS  = 1 << 0
BIG_IMPORT    = 4096
RATE_LATENCY  = 100
RATE_OVERHEAD = 64
RATE_TARGET   = 1.0
ERROR_TIMEOUT = 200000


# -----------------------------------------------------------------------------
# Set-up and memory images
# -----------------------------------------------------------------------------
async def load_all(env, box, buffers):
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)


async def bench(dut, seed=61, load=True, **env_args):
    """Block with a 512-atom water box written, and loaded unless told otherwise."""
    env = await vmd_env.make_env(dut, **env_args)
    box, nlist, table_set = vmd_env.water_case(ATOMS, seed)
    short = water.NeighborList(nlist.lists[:SHORT_LISTS])
    buffers = await env.write_inputs(box, table_set, [short])
    await env.set_box(box.box_reg)
    if load:
        await load_all(env, box, buffers)
    env.exports_checked = 0
    return env, box, nlist, buffers


def short_run(buffers):
    return image.run_pairs(*buffers.lists[0])


def record_value(rng, magnitude=1 << 40, flags=0):
    """Record of three signed components with junk in bits 63:48, which import ignores."""
    parts = []
    for _ in range(3):
        value = rng.randrange(-magnitude, magnitude) & FORCE_MASK
        parts.append(value | rng.getrandbits(16) << FORCE_BITS)
    return (parts[0], parts[1], parts[2], flags)


def write_records(env, values):
    """Records with random bits 255:195 and a random unused half in an odd last beat."""
    rng = env.rng
    data = bytearray(image.force_records_image(values))
    for k in range(len(values)):
        base = k * image.RECORD_BYTES
        data[base + 24] |= rng.getrandbits(5) << 3
        data[base + 25:base + 32] = bytes(rng.getrandbits(8) for _ in range(7))
    for k in range(len(values) * image.RECORD_BYTES, len(data)):
        data[k] = rng.getrandbits(8)
    address = env.alloc.alloc(len(data))
    env.memory.write(address, data)
    return address


def write_index(env, words):
    """Index words; the unused words of the last beat hold 0xFFFF, which import must ignore."""
    words = list(words) + [0xFFFF] * (-len(words) % image.INDEX_WORDS_PER_BEAT)
    data = image.index_image(words)
    address = env.alloc.alloc(len(data))
    env.memory.write(address, data)
    return address


def new_import(env, words, values):
    return image.import_forces(write_records(env, values), write_index(env, words), len(words))


def new_store(env):
    address = env.alloc.alloc(scenario.store_size(ATOMS))
    env.prepare_store(address, ATOMS)
    return address


def new_export(env, count):
    """Export region under canary bytes with one spare beat behind it."""
    size = image.export_bytes(count) + image.BEAT_BYTES
    address = env.alloc.alloc(size)
    env.ram.write(address, bytes([vmd_env.CANARY]) * size)
    env.allow_writes(address, count * image.RECORD_BYTES)
    return address


def untouched(env, address, nbytes):
    return env.ram.read(address, nbytes) == bytes([vmd_env.CANARY]) * nbytes


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_export(env, export):
    count = export.count
    data = env.ram.read(export.address, count * image.RECORD_BYTES)
    forces, overflow, upper = image.parse_records(data, count)
    mismatch = np.flatnonzero(np.any(forces != export.forces, axis=1))
    assert len(mismatch) == 0, "export of %d from %d: forces differ at records %s: got %s expected %s" % (
        count, export.first, mismatch[:4].tolist(), forces[mismatch[:4]].tolist(),
        export.forces[mismatch[:4]].tolist())
    bad = np.flatnonzero(np.any((overflow != export.overflow) & export.overflow_known, axis=1))
    assert len(bad) == 0, "export overflow bits differ at records %s" % bad[:8].tolist()
    assert not np.any(upper), "export record bits 255:195 not zero"
    tail = count * image.RECORD_BYTES
    spare = image.export_bytes(count) + image.BEAT_BYTES - tail
    assert untouched(env, export.address + tail, spare), "export wrote past record %d" % (count - 1)


def check_exports(env):
    exports = env.model.exports[env.exports_checked:]
    for export in exports:
        check_export(env, export)
    env.exports_checked = len(env.model.exports)
    return exports


async def run_ring(env, descs, timeout=100000):
    """Hand over a ring that ends in FENCE irq=1 and check every result against the model."""
    await env.submit(descs)
    assert env.model.err_cause == 0, "model stopped: %s" % model.CAUSE_NAMES[env.model.err_cause]
    cycles = await env.wait_fence(timeout)
    stores = env.check_stores()
    exports = check_exports(env)
    await env.check_registers()
    return cycles, stores, exports


async def finish_abort(env):
    await env.wait_irq(20000)
    await env.wait_status(lambda s: not s & (model.STATUS_ABORT_BUSY | model.STATUS_STOPPED), 20000, "abort")
    status = await env.reg("IRQ_STATUS")
    assert status & model.IRQ_ABORT, "IRQ_STATUS 0x%x without the abort bit" % status
    await env.clear_irq(model.IRQ_ABORT)


def model_accumulators(env):
    """The model's accumulator array in the shape of a store result."""
    forces, overflow, known = env.model.accumulators.read(env.model.capacity)
    return SimpleNamespace(atom_count=env.model.capacity, forces=forces, overflow=overflow, overflow_known=known)


def check_accumulators(env, label, cleared=None):
    """Every accumulator row of the stopped block against the model's array.

    cleared is a (first, count) range that an export cut short by a write
    error may have zeroed as it read it: each row there must hold either the
    model's value or zero with its overflow bits clear.
    """
    forces, overflow = env.read_accumulators()
    expected = model_accumulators(env)
    wrong = np.any(forces != expected.forces, axis=1) | np.any((overflow != expected.overflow)
                                                              & expected.overflow_known, axis=1)
    if cleared is not None:
        rows = slice(cleared[0], cleared[0] + cleared[1])
        zero = ~np.any(forces[rows], axis=1) & ~np.any(overflow[rows], axis=1)
        wrong[rows] &= ~zero
    bad = np.flatnonzero(wrong)
    assert len(bad) == 0, "%s: accumulators differ at %d atoms, first %s: got %s %s, expected %s %s" % (
        label, len(bad), bad[:4].tolist(), forces[bad[:4]].tolist(), overflow[bad[:4]].astype(int).tolist(),
        expected.forces[bad[:4]].tolist(), expected.overflow[bad[:4]].astype(int).tolist())
    return forces, overflow


async def expect_error(env, descs, cause, failing, label, cleared=None):
    """Hand over descs, check the stop, its report and the accumulators, then abort.

    The accumulators read in the stopped state are left in
    env.stopped_accumulators, because the abort clears them.
    """
    writes = len(env.write_log)
    placed = await env.submit(descs)
    assert env.model.err_cause == cause, "%s: model gives %s, the case wants %s" % (
        label, model.CAUSE_NAMES[env.model.err_cause], model.CAUSE_NAMES[cause])
    assert env.model.err_addr == env.ring.address(placed[failing])
    await env.wait_irq(ERROR_TIMEOUT)
    await env.wait_status(lambda s: s & model.STATUS_STOPPED, 20000, "stop")
    seen = await env.reg("ERR_CAUSE")
    assert seen == cause, "%s: ERR_CAUSE %s, expected %s" % (label, model.CAUSE_NAMES.get(seen, seen),
                                                           model.CAUSE_NAMES[cause])
    for name in ("ERR_ADDR_LO", "ERR_ADDR_HI", "RING_HEAD", "IRQ_STATUS", "COMPLETED", "STATUS"):
        await env.check_reg(name)
    env.stopped_accumulators = check_accumulators(env, label, cleared)
    new_writes = env.write_log[writes:]
    await env.clear_irq(model.IRQ_ERROR)
    await env.abort()
    await finish_abort(env)
    await env.check_registers(("ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "RING_HEAD", "IRQ_STATUS", "STATUS",
                               "LOADED", "ATOM_COUNT"))
    env.clear_errors()
    env.read_latency_ranges.clear()
    env.log.info("%s: %s reported", label, model.CAUSE_NAMES[cause])
    return new_writes


def contract_sums(words, values, atom_count, sums=None):
    """Sequential reading of the import rule: 48-bit wrapping adds, flags ORed, a wrap sets its flag."""
    sums = {} if sums is None else sums
    for word, (fx, fy, fz, flags) in zip(words, values):
        if word >> 14 or word >= atom_count:
            break
        total, overflow = sums.get(word, ([0, 0, 0], 0))
        for axis, component in enumerate((fx, fy, fz)):
            low = component & FORCE_MASK
            add = low - (1 << FORCE_BITS) if low >> (FORCE_BITS - 1) else low
            exact = total[axis] + add
            if not FORCE_LOW <= exact <= FORCE_HIGH:
                overflow |= 1 << axis
            total[axis] = ((exact - FORCE_LOW) & FORCE_MASK) + FORCE_LOW
        sums[word] = (total, overflow | flags)
    return sums


def check_contract(store, sums, label):
    """The model's store against the contract reading above; a mismatch is a model question."""
    expected = np.zeros((store.atom_count, 3), dtype=np.int64)
    flags = np.zeros((store.atom_count, 3), dtype=bool)
    for atom, (total, overflow) in sums.items():
        expected[atom] = total
        flags[atom] = [bool(overflow >> axis & 1) for axis in range(3)]
    bad = np.flatnonzero(np.any(store.forces != expected, axis=1))
    assert len(bad) == 0, "%s: model forces differ from the contract reading at atoms %s" % (label, bad[:8].tolist())
    bad = np.flatnonzero(np.any((store.overflow != flags) & store.overflow_known, axis=1))
    assert len(bad) == 0, "%s: model overflow differs from the contract reading at atoms %s" % (label,
                                                                                               bad[:8].tolist())
    return flags


def check_stopped_contract(env, words, values, label):
    """The accumulators read at the stop against the contract reading of the walk, from cleared ones."""
    forces, overflow = env.stopped_accumulators
    state = SimpleNamespace(atom_count=len(forces), forces=forces, overflow=overflow,
                            overflow_known=np.ones_like(overflow))
    check_contract(state, contract_sums(words, values, ATOMS), label)


# -----------------------------------------------------------------------------
# Read channel monitor
# -----------------------------------------------------------------------------
class ReadMonitor:
    """Cycle of every read address handshake, of every beat and of the last beat of each burst.

    Bursts of one ID return in order, so a beat of an ID belongs to the
    oldest open burst of that ID. A burst is [address, address cycle, last
    beat cycle, beats seen].
    """

    def __init__(self, env):
        self.env = env
        self.bursts = []
        self.open = {}
        self.landed = {}
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if vmd_env.known(dut.m_axi_arvalid.value) == 1 and vmd_env.known(dut.m_axi_arready.value) == 1:
                burst = [int(dut.m_axi_araddr.value), self.env.cycle, None, 0]
                self.bursts.append(burst)
                self.open.setdefault(int(dut.m_axi_arid.value), []).append(burst)
            if vmd_env.known(dut.m_axi_rvalid.value) == 1 and vmd_env.known(dut.m_axi_rready.value) == 1:
                pending = self.open.get(int(dut.m_axi_rid.value))
                if pending:
                    burst = pending[0]
                    self.landed[burst[0] + image.BEAT_BYTES * burst[3]] = self.env.cycle
                    burst[3] += 1
                    if vmd_env.known(dut.m_axi_rlast.value) == 1:
                        burst[2] = self.env.cycle
                        pending.pop(0)

    def stop(self):
        self.task.cancel()

    def within(self, regions):
        return [b for b in self.bursts if any(low <= b[0] < high for low, high in regions)]


def import_regions(desc):
    count = desc.count
    return [(desc.address, desc.address + image.export_bytes(count)),
            (desc.index, desc.index + image.BEAT_BYTES * -(-count // image.INDEX_WORDS_PER_BEAT))]


# -----------------------------------------------------------------------------
# Export
# -----------------------------------------------------------------------------
@cocotb.test()
async def export_ranges_with_and_without_clear(dut):
    """One atom, odd count from an odd first, the last atom, ranges at the limit, each then a store."""
    env, box, nlist, buffers = await bench(dut)
    run = short_run(buffers)

    # reference accumulators of one run
    await run_ring(env, [run, image.store_forces(new_store(env), clear=True), image.fence(True)])
    reference = env.model.stores[-1]
    assert reference.forces[ATOMS - 1].any(), "the run leaves the last atom without force"

    cases = [(7, 1, False), (37, 13, True), (ATOMS - 1, 1, True), (100, ATOMS - 100, False),
             (201, ATOMS - 201, True), (0, ATOMS, True)]
    descs = []
    for first, count, clear in cases:
        descs += [run, image.export_forces(new_export(env, count), first, count, clear),
                  image.store_forces(new_store(env), clear=True)]
    descs.append(image.fence(True))
    _, stores, exports = await run_ring(env, descs)
    assert len(exports) == len(cases) and len(stores) == len(cases)

    # the model against the contract: cleared range zero, energy and virial untouched
    for (first, count, clear), export, store in zip(cases, exports, stores):
        assert (export.forces == reference.forces[first:first + count]).all(), "model export differs"
        kept = reference.forces.copy()
        if clear:
            kept[first:first + count] = 0
        assert (store.forces == kept).all(), "model store after export %d+%d differs" % (first, count)
        assert store.energy == reference.energy and store.virial == reference.virial
        assert reference.energy != 0
    await env.finish()


@cocotb.test()
async def export_adjacent_and_back_to_back(dut):
    """Adjacent exports, export then STORE_FORCES at once, a cleared range exported again, COMPLETED."""
    env, box, nlist, buffers = await bench(dut, seed=62)
    descs = [
        short_run(buffers),
        image.export_forces(new_export(env, 100), 0, 100, clear=True),
        image.export_forces(new_export(env, 200), 100, 200, clear=False),
        image.store_forces(new_store(env), clear=False),
        image.export_forces(new_export(env, 101), 50, 101, clear=True),
        image.export_forces(new_export(env, 3), 149, 3, clear=False),
        image.store_forces(new_store(env), clear=True),
        image.fence(True),
    ]
    before = await env.reg("COMPLETED")
    _, stores, exports = await run_ring(env, descs)
    assert await env.reg("COMPLETED") == before + len(descs), "COMPLETED does not count every descriptor"
    assert not exports[2].forces[:50].any(), "model: the cleared range is not zero on the second export"
    assert exports[3].forces[0].tolist() == [0, 0, 0]
    await env.finish()


@cocotb.test()
async def export_range_and_decode_errors(dut):
    """RANGE before loads, one past the limit, wrapped ranges, count 0, and decode faults."""
    env, box, nlist, buffers = await bench(dut, seed=63, load=False)
    region = new_export(env, 32)
    region_bytes = image.export_bytes(32) + image.BEAT_BYTES

    # ATOM_COUNT is 0 before any LOAD_ATOMS, so RANGE outranks NOT_LOADED
    await expect_error(env, [image.fence(False), image.export_forces(region, 0, 1, clear=True), image.fence(True)],
                       model.CAUSE_RANGE, 1, "export before load")
    words = [3, 9]
    imp = new_import(env, words, [record_value(env.rng) for _ in words])
    await expect_error(env, [imp, image.fence(True)], model.CAUSE_NOT_LOADED, 0, "import before load")
    await load_all(env, box, buffers)

    cases = [
        (0, ATOMS + 1, model.CAUSE_RANGE, "one past the limit"),
        (ATOMS - 8, 9, model.CAUSE_RANGE, "one past the limit from the tail"),
        (ATOMS, 1, model.CAUSE_RANGE, "first at ATOM_COUNT"),
        ((1 << 32) - 16, 32, model.CAUSE_RANGE, "first + count wraps to 16"),
        (1, (1 << 32) - 1, model.CAUSE_RANGE, "first + count wraps to 0"),
        (0, 0, model.CAUSE_RANGE, "count 0"),
    ]
    for first, count, cause, label in cases:
        desc = image.export_forces(region, first, count, clear=True)
        writes = await expect_error(env, [short_run(buffers), image.store_forces(new_store(env), clear=False),
                                          desc, image.fence(True)], cause, 2, label)
        assert untouched(env, region, region_bytes), "%s: region written" % label
        assert not [w for w in writes if region <= w[0] < region + region_bytes], "%s: write to the region" % label
        before = env.check_stores()[-1]
        forces, overflow = env.stopped_accumulators
        assert before.forces.any(), "%s: the run left no force to clear" % label
        assert (forces[:ATOMS] == before.forces).all() and not forces[ATOMS:].any(), (
            "%s: accumulators differ from the store before the export" % label)
        assert not np.any((overflow[:ATOMS] != before.overflow) & before.overflow_known), (
            "%s: overflow bits differ from the store before the export" % label)

    # decode faults of both opcodes
    good = image.export_forces(region, 0, 4)
    faults = [
        (image.export_forces(region + 32, 0, 4), model.CAUSE_MISALIGNED, "export address"),
        (image.Descriptor(good.word | 1 << 10), model.CAUSE_RESERVED, "export bit 10"),
        (image.Descriptor(good.word | 1 << 160), model.CAUSE_RESERVED, "export bit 160"),
        (image.Descriptor(imp.word | 1 << 9), model.CAUSE_RESERVED, "import bit 9"),
        (image.Descriptor(imp.word | 1 << 128), model.CAUSE_RESERVED, "import bit 128"),
        (image.import_forces(imp.address, imp.index + 2, 2), model.CAUSE_MISALIGNED, "import index"),
        (image.import_forces(imp.address + 32, imp.index, 2), model.CAUSE_MISALIGNED, "import address"),
        (image.import_forces(imp.address, imp.index, 0), model.CAUSE_RANGE, "import count 0"),
        (image.import_forces(imp.address, imp.index, 65537), model.CAUSE_RANGE, "import count 65,537"),
    ]
    for desc, cause, label in faults:
        await expect_error(env, [image.fence(False), desc, image.fence(True)], cause, 1, label)
    env.check_stores()
    await env.finish()


@cocotb.test()
async def export_write_error(dut):
    """Write errors on an export: AXI_WRITE at the export, stopped, and the export never counted."""
    env, box, nlist, buffers = await bench(dut, seed=72)
    first, count = 37, 101
    last_beat = image.export_bytes(count) // image.BEAT_BYTES - 1
    cases = [(3, vmd_env.RESP_SLVERR, False, False), (20, vmd_env.RESP_SLVERR, True, True),
             (last_beat, vmd_env.RESP_DECERR, False, True)]
    for beat, resp, clear, fence_ahead in cases:
        label = "export write error at beat %d%s%s" % (beat, ", clear" if clear else "",
                                                        ", after a fence" if fence_ahead else "")
        region = new_export(env, count)
        env.inject_write_error(region + image.BEAT_BYTES * beat, region + image.BEAT_BYTES * (beat + 1), resp)
        completed = await env.reg("COMPLETED")
        ahead = [short_run(buffers)] + ([image.fence(False)] if fence_ahead else [])
        descs = ahead + [image.export_forces(region, first, count, clear), image.store_forces(new_store(env)),
                         image.fence(True)]
        await expect_error(env, descs, model.CAUSE_AXI_WRITE, len(ahead), label,
                           cleared=(first, count) if clear else None)
        forces, _ = env.stopped_accumulators
        assert forces[first:first + count].any() or clear, "%s: the run left no force in the range" % label

        # COMPLETED holds the run only once a fence has counted it, and never the export
        expected = completed + (2 if fence_ahead else 0)
        seen = await env.reg("COMPLETED")
        assert seen == expected, "%s: COMPLETED %d after the stop, expected %d" % (label, seen, expected)
        await run_ring(env, [image.fence(True)])
        expected = completed + (3 if fence_ahead else 2)
        seen = await env.reg("COMPLETED")
        assert seen == expected, "%s: COMPLETED %d after the next fence, expected %d" % (label, seen, expected)
    await env.finish()


@cocotb.test()
async def decode_fault_combinations(dut):
    """Several faults on one export or import: the lowest cause code is reported."""
    env, box, nlist, buffers = await bench(dut, seed=73, load=False)
    region = new_export(env, 32)
    words = [3, 9]
    imp = new_import(env, words, [record_value(env.rng) for _ in words])

    def export(offset=0, first=0, count=4, bits=()):
        return image.descriptor(image.OP_EXPORT_FORCES, count=count, address=region + offset, first=first,
                                extra=sum(1 << bit for bit in bits))

    def import_(offset=0, index_offset=0, count=2, bits=()):
        return image.descriptor(image.OP_IMPORT_FORCES, count=count, address=imp.address + offset,
                                index=imp.index + index_offset, extra=sum(1 << bit for bit in bits))

    # ATOM_COUNT 0 and no atoms loaded, so RANGE and NOT_LOADED also apply at the head
    before_load = [
        (export(offset=16), model.CAUSE_MISALIGNED, "export address, nothing loaded"),
        (export(bits=[11]), model.CAUSE_RESERVED, "export bit 11, nothing loaded"),
        (import_(offset=32), model.CAUSE_MISALIGNED, "import address, nothing loaded"),
        (import_(count=0), model.CAUSE_RANGE, "import count 0, nothing loaded"),
        (import_(bits=[8]), model.CAUSE_RESERVED, "import bit 8, nothing loaded"),
    ]
    after_load = [
        (export(offset=8, bits=[12]), model.CAUSE_RESERVED, "export bit 12 and address"),
        (export(offset=32, count=0), model.CAUSE_MISALIGNED, "export count 0 and address"),
        (export(count=0, bits=[200]), model.CAUSE_RESERVED, "export bit 200 and count 0"),
        (export(offset=4, first=ATOMS), model.CAUSE_MISALIGNED, "export address and first at ATOM_COUNT"),
        (export(first=(1 << 32) - 16, count=32, bits=[23]), model.CAUSE_RESERVED, "export bit 23 and wrapped range"),
        (export(offset=1, count=0, bits=[8, 160]), model.CAUSE_RESERVED, "export bits 8 and 160, address, count 0"),
        (import_(index_offset=8, bits=[9]), model.CAUSE_RESERVED, "import bit 9 and index address"),
        (import_(offset=32, count=0), model.CAUSE_MISALIGNED, "import count 0 and address"),
        (import_(index_offset=62, count=65537), model.CAUSE_MISALIGNED, "import count 65,537 and index address"),
        (import_(count=0, bits=[128]), model.CAUSE_RESERVED, "import bit 128 and count 0"),
        (import_(offset=2, index_offset=2, count=0, bits=[15, 191]), model.CAUSE_RESERVED,
         "import bits 15 and 191, both addresses, count 0"),
    ]
    for desc, cause, label in before_load:
        await expect_error(env, [image.fence(False), desc, image.fence(True)], cause, 1, label)
    await load_all(env, box, buffers)
    for desc, cause, label in after_load:
        await expect_error(env, [image.fence(False), desc, image.fence(True)], cause, 1, label)
    env.check_stores()
    await env.finish()


def deposit_accumulators(env, rng):
    """Random forces and overflow bits written into every accumulator row by hierarchy and into the model.

    After an abort every accumulator is zero and the atoms are not loaded, so
    no descriptor can make one nonzero. The rows are written directly to give
    a refused export something that a clear would change. The bank checkers
    keep their own copy of the rows, so a read-out of a written row also
    fails the test.
    """
    banks = env.cfg["banks"]
    capacity = env.cfg["capacity"]
    forces = np.array([[rng.randrange(FORCE_LOW, FORCE_HIGH + 1) for _ in range(3)] for _ in range(capacity)],
                      dtype=np.int64)
    flags = np.array([[rng.random() < 0.25 for _ in range(3)] for _ in range(capacity)], dtype=bool)
    for atom in range(capacity):
        word = 0
        for axis in range(3):
            word |= (int(forces[atom, axis]) & FORCE_MASK) << (vmd_env.ACCUM_FORCE_BITS * axis)
            word |= int(flags[atom, axis]) << (vmd_env.ACCUM_FLAGS_LSB + axis)
        bank, row = atom % banks, atom // banks
        env.dut.u_scatter.g_bank[bank].u_accum.u_ram.g_flop.mem_reg[row].value = word
    env.model.accumulators.add(np.arange(capacity), forces, flags)
    return forces, flags


@cocotb.test()
async def export_refused_not_loaded(dut):
    """EXPORT_FORCES inside the ATOM_COUNT of an atom load cut short: NOT_LOADED, nothing written or cleared."""
    env, box, nlist, buffers = await bench(dut, seed=74)
    rng = env.rng

    # a run leaves forces, then a reload of the same atoms fails on one beat
    env.inject_read_error(buffers.atoms + 2048, buffers.atoms + 2112, vmd_env.RESP_SLVERR)
    await expect_error(env, [short_run(buffers), image.load_atoms(buffers.atoms, box.count), image.fence(True)],
                       model.CAUSE_AXI_READ, 1, "atom load cut short")
    forces, _ = env.stopped_accumulators
    assert forces.any(), "the run left no force before the failed load"
    assert not env.model.atoms_loaded and env.model.atom_count == ATOMS, "model: atoms loaded or count changed"
    loaded = await env.reg("LOADED")
    atom_count = await env.reg("ATOM_COUNT")
    assert not loaded & LOADED_ATOMS and atom_count == ATOMS, (
        "after the abort LOADED 0x%x ATOM_COUNT %d" % (loaded, atom_count))

    cases = [(0, ATOMS, True, "whole range, clear"), (ATOMS - 9, 9, True, "last atoms, clear"),
             (37, 13, False, "middle, no clear")]
    for first, count, clear, label in cases:
        await env.wait_idle(20000)
        await RisingEdge(dut.clk)
        deposited, flags = deposit_accumulators(env, rng)
        await ClockCycles(dut.clk, 2)
        region = new_export(env, count)
        region_bytes = image.export_bytes(count) + image.BEAT_BYTES
        writes = await expect_error(env, [image.fence(False), image.export_forces(region, first, count, clear),
                                          image.fence(True)], model.CAUSE_NOT_LOADED, 1, label)

        # the refused export writes nothing and clears no row
        assert not writes, "%s: %d writes, first at 0x%x" % (label, len(writes), writes[0][0])
        assert untouched(env, region, region_bytes), "%s: region written" % label
        forces, overflow = env.stopped_accumulators
        rows = slice(first, first + count)
        assert (forces[rows] == deposited[rows]).all() and (overflow[rows] == flags[rows]).all(), (
            "%s: accumulators of the range changed" % label)
    await env.finish()
