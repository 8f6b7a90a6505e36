# =============================================================================
# test_top_halo.py : force export and import descriptors at the top level
# =============================================================================

from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi.constants import AxiResp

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


# -----------------------------------------------------------------------------
# Import
# -----------------------------------------------------------------------------
def forwarding_list(rng):
    """The same atom at every distance from 1 to the forwarding depth, flagged then clean and the reverse.

    Fillers come from the same bank as the repeated atom and, in a second
    pass, from other banks, and never name a repeated atom.
    """
    words, values = [], []
    repeated = iter(range(64))
    fillers = [a for a in range(64, ATOMS)]
    for same_bank in (True, False):
        for distance in range(1, FORWARD_DEPTH + 1):
            for flagged_first in (True, False):
                atom = next(repeated)
                pool = [a for a in fillers if (a % BANKS == atom % BANKS) == same_bank]
                flags = rng.randrange(1, 8)
                first = record_value(rng, flags=flags if flagged_first else 0)
                last = record_value(rng, flags=0 if flagged_first else flags)
                words += [atom] + rng.sample(pool, distance - 1) + [atom]
                values += [first] + [record_value(rng) for _ in range(distance - 1)] + [last]
    return words, values


def wrap_list():
    """Adds that leave the 48-bit range in both directions, and one that comes back."""
    high, low = FORCE_HIGH, FORCE_LOW & FORCE_MASK
    words = [30, 30, 31, 31, 32, 32, 32]
    values = [(high, low, 5, 0), (1, FORCE_MASK, 7, 0),
              (high, high, high, 0), (high, high, high, 0),
              (high, 0, 0, 0), (high, 0, 0, 0), (2, 0, 0, 0)]
    return words, values


@cocotb.test()
async def import_adds(dut):
    """One record, forwarding distances with flags, one bank, overflow bits, wrapping adds."""
    env, box, nlist, buffers = await bench(dut, seed=64)
    rng = env.rng
    cases = []
    cases.append(("one record", [5], [record_value(rng)]))
    cases.append(("forwarding",) + forwarding_list(rng))
    bank = [a for a in range(ATOMS) if a % BANKS == 3]
    words = [rng.choice(bank) for _ in range(301)]
    cases.append(("one bank", words, [record_value(rng, flags=rng.choice((0, 0, 0, 2))) for _ in words]))
    words = [rng.randrange(ATOMS) for _ in range(64)]
    cases.append(("overflow bits", words, [record_value(rng, flags=rng.randrange(8)) for _ in words]))
    cases.append(("wrapping adds",) + wrap_list())

    descs = []
    for _, words, values in cases:
        descs += [new_import(env, words, values), image.store_forces(new_store(env), clear=True)]
    descs.append(image.fence(True))
    _, stores, _ = await run_ring(env, descs)
    for (label, words, values), store in zip(cases, stores):
        flags = check_contract(store, contract_sums(words, values, ATOMS), label)
        if label == "wrapping adds":
            assert flags[30].tolist() == [True, True, False] and flags[31].all() and flags[32, 0]
            assert store.overflow_known[30:33].all(), "model leaves the wrap flags open"
    await env.finish()


LATENCY_SETTINGS = [("random 50-200", vmd_env.READ_LATENCY, None),
                    ("fixed 4", (4, 4), None),
                    ("index slow, records fast", vmd_env.READ_LATENCY, ((200, 200), (10, 30)))]


def set_import_latency(env, desc, latency, split):
    """Default read latency, and with split that of the index list and of the records."""
    env.read_latency = latency
    if split is not None:
        index_low, index_high = import_regions(desc)[1]
        env.set_read_latency(index_low, index_high, split[0])
        env.set_read_latency(desc.address, desc.address + image.export_bytes(desc.count), split[1])


def check_same_stops(stopped):
    """Accumulators read at the stop of one case must not depend on the latency setting."""
    differ = ["%s: %s against %s" % (label, seen[0][0], other[0]) for label, seen in stopped.items()
              for other in seen[1:]
              if not (np.array_equal(seen[0][1], other[1]) and np.array_equal(seen[0][2], other[2]))]
    assert not differ, "accumulators after the stop differ between latency settings: %s" % "; ".join(differ)


@cocotb.test()
async def import_index_errors(dut):
    """INDEX and LIST_FORMAT at the first, a middle and the last position, and a word of 0xFFFF.

    Every case runs at the default latency, and one INDEX and one
    LIST_FORMAT word at each position and the 0xFFFF word also run at the
    two other latency settings, to keep the module short.
    """
    env, box, nlist, buffers = await bench(dut, seed=65)
    rng = env.rng
    count = 40
    cases = []
    for position in (0, 20, count - 1):
        for bad, cause in ((ATOMS, model.CAUSE_INDEX), (0x3FFF, model.CAUSE_INDEX),
                           (INDEX_FLAGS | 3, model.CAUSE_LIST_FORMAT), (2 * INDEX_FLAGS | 3, model.CAUSE_LIST_FORMAT),
                           (3 * INDEX_FLAGS | 3, model.CAUSE_LIST_FORMAT)):
            cases.append((position, bad, cause))
    cases.append((17, 0xFFFF, model.CAUSE_LIST_FORMAT))
    repeated = [(position, bad) for position in (0, 20, count - 1) for bad in (ATOMS, INDEX_FLAGS | 3)]
    repeated.append((17, 0xFFFF))
    inputs = {}
    for position, bad, _ in cases:
        words = [rng.randrange(ATOMS) for _ in range(count)]
        words[position] = bad
        inputs[position, bad] = (words, [record_value(rng) for _ in words])

    stopped = {}
    for setting, (name, latency, split) in enumerate(LATENCY_SETTINGS):
        for position, bad, cause in cases:
            if setting and (position, bad) not in repeated:
                continue
            words, values = inputs[position, bad]
            desc = new_import(env, words, values)
            set_import_latency(env, desc, latency, split)
            label = "word 0x%04x at %d" % (bad, position)
            # an import behind a run only where the bad word comes first, to keep the module short
            ahead = [short_run(buffers)] if position == 0 and bad == ATOMS else []
            await expect_error(env, ahead + [desc, image.store_forces(new_store(env)), image.fence(True)],
                               cause, len(ahead), "%s, %s" % (label, name))
            added = env.model.imports[-1].adds
            assert len(added) == position, "model added %d records before position %d" % (len(added), position)
            if not ahead:
                check_stopped_contract(env, words, values, "%s, %s" % (label, name))
            stopped.setdefault(label, []).append((name,) + env.stopped_accumulators)
    env.read_latency = vmd_env.READ_LATENCY
    check_same_stops(stopped)
    await env.finish()


def read_error_cases(env, count):
    """(label, words, values, error ranges, cause) of the in-order stop rule."""
    rng = env.rng
    good = [rng.randrange(1, ATOMS) for _ in range(count)]
    values = [record_value(rng, flags=rng.randrange(8)) for _ in range(count)]
    cases = []

    def ranges(index_beats=(), record_beats=()):
        return [("index", b) for b in index_beats] + [("records", b) for b in record_beats]

    cases.append(("record beat error", good, ranges(record_beats=[137]), model.CAUSE_AXI_READ))
    cases.append(("index beat error, zero data", good, ranges(index_beats=[1]), model.CAUSE_AXI_READ))
    cases.append(("index error before a record error", good, ranges(index_beats=[2], record_beats=[40]),
                  model.CAUSE_AXI_READ))
    bad = list(good)
    bad[0] = ATOMS + 7
    cases.append(("INDEX at 0, records 384-415 fail", bad, ranges(record_beats=range(192, 208)),
                  model.CAUSE_INDEX))
    bad = list(good)
    bad[10] = 0xFFFF
    cases.append(("0xFFFF at 10, index beat 1 fails", bad, ranges(index_beats=[1]), model.CAUSE_LIST_FORMAT))
    return [(label, words, values, errors, cause) for label, words, errors, cause in cases]


def stop_position(words, errors):
    """First position whose index beat or record beat failed, or whose word is bad."""
    stops = [len(words)]
    stops += [k for k, word in enumerate(words) if word >> 14 or word >= ATOMS][:1]
    stops += [image.INDEX_WORDS_PER_BEAT * beat for stream, beat in errors if stream == "index"]
    stops += [image.RECORDS_PER_BEAT * beat for stream, beat in errors if stream == "records"]
    return min(stops)


@cocotb.test()
async def import_read_errors(dut):
    """AXI read errors on records and index: same cause on three latency settings."""
    env, box, nlist, buffers = await bench(dut, seed=66)
    count = 600
    cases = read_error_cases(env, count)
    causes = {}
    stopped = {}
    for name, latency, split in LATENCY_SETTINGS:
        for label, words, values, errors, cause in cases:
            desc = new_import(env, words, values)
            set_import_latency(env, desc, latency, split)
            for stream, beat in errors:
                base = desc.index if stream == "index" else desc.address
                resp = vmd_env.RESP_DECERR if beat % 2 else vmd_env.RESP_SLVERR
                env.inject_read_error(base + 64 * beat, base + 64 * beat + 64, resp)
            await expect_error(env, [desc, image.store_forces(new_store(env)), image.fence(True)], cause, 0,
                               "%s, %s" % (label, name))
            adds = env.model.imports[-1].adds
            assert all(atom != 0 for atom, _, _ in adds), "model added to atom 0"
            causes.setdefault(label, set()).add(cause)

            # records before the first failing position only, and never one under a failed index beat
            stop = stop_position(words, errors)
            check_stopped_contract(env, words[:stop], values[:stop], "%s, %s" % (label, name))
            forces, overflow = env.stopped_accumulators
            assert not forces[0].any() and not overflow[0].any(), "%s, %s: atom 0 holds %s %s" % (
                label, name, forces[0].tolist(), overflow[0].astype(int).tolist())
            stopped.setdefault(label, []).append((name,) + env.stopped_accumulators)
    env.read_latency = vmd_env.READ_LATENCY
    assert all(len(c) == 1 for c in causes.values())
    check_same_stops(stopped)
    await env.finish()


@cocotb.test()
async def import_no_hang(dut):
    """4,096 records with index latency 200 and record latency 50, then the reverse."""
    env, box, nlist, buffers = await bench(dut, seed=67)
    rng = env.rng
    for index_latency, record_latency in ((200, 50), (50, 200)):
        words = [rng.randrange(ATOMS) for _ in range(BIG_IMPORT)]
        desc = new_import(env, words, [record_value(rng, flags=rng.randrange(8)) for _ in words])
        index_low, index_high = import_regions(desc)[1]
        env.set_read_latency(index_low, index_high, (index_latency, index_latency))
        env.set_read_latency(desc.address, desc.address + image.export_bytes(BIG_IMPORT),
                             (record_latency, record_latency))
        cycles, _, _ = await run_ring(env, [desc, image.store_forces(new_store(env)), image.fence(True)],
                                      timeout=60000)
        env.log.info("import of %d records, index latency %d, record latency %d: %d cycles to the fence",
                     BIG_IMPORT, index_latency, record_latency, cycles)
        env.read_latency_ranges.clear()
    await env.finish()


@cocotb.test()
async def import_rate(dut):
    """Import of 4,096 records at fixed latency with no backpressure: one record per cycle once landed.

    Position k can be added once its index beat and its record beat have
    landed, at cycle ready[k]. A unit that adds one record per cycle
    whenever its data is there completes by max(ready[k] + count - k) over
    every k, and the fence interrupt must follow within RATE_OVERHEAD
    cycles of that. The memory interleaves the beats of different bursts, so
    the landing times and not the latency alone set the bound.
    """
    env, box, nlist, buffers = await bench(dut, seed=68, backpressure=0,
                                           read_latency=(RATE_LATENCY, RATE_LATENCY))
    rng = env.rng
    words = [rng.randrange(ATOMS) for _ in range(BIG_IMPORT)]
    desc = new_import(env, words, [record_value(rng) for _ in words])
    monitor = ReadMonitor(env)
    await env.submit([desc, image.fence(True)])
    await env.wait_irq(60000)
    done = env.cycle
    monitor.stop()
    await env.clear_irq(model.IRQ_FENCE)
    bursts = monitor.within(import_regions(desc))
    assert bursts, "no import read seen"

    # landing cycle of each position's data
    ready = [max(monitor.landed[desc.index + image.BEAT_BYTES * (k // image.INDEX_WORDS_PER_BEAT)],
                 monitor.landed[desc.address + image.BEAT_BYTES * (k // image.RECORDS_PER_BEAT)])
             for k in range(BIG_IMPORT)]
    landed = min(ready)
    finish = max(ready[k] + BIG_IMPORT - k for k in range(BIG_IMPORT))
    cycles = done - landed
    env.log.info("import rate: %d records in %d cycles from the first landed record, %.3f records per cycle "
                 "(target %.1f), done %d cycles after the one-per-cycle finish (bound %d), last record landed "
                 "after %d cycles", BIG_IMPORT, cycles, BIG_IMPORT / cycles, RATE_TARGET, done - finish,
                 RATE_OVERHEAD, max(ready) - landed)
    assert done - finish <= RATE_OVERHEAD, "import done %d cycles after its one-per-cycle finish, bound %d" % (
        done - finish, RATE_OVERHEAD)
    await run_ring(env, [image.store_forces(new_store(env)), image.fence(True)])
    await env.finish()


# -----------------------------------------------------------------------------
# Abort, reset and order against runs
# -----------------------------------------------------------------------------
async def start_long_import(env):
    """Hand over a 4,096-record import that the test will cut, and wait for its reads."""
    rng = env.rng
    words = [rng.randrange(ATOMS) for _ in range(BIG_IMPORT)]
    desc = new_import(env, words, [record_value(rng, flags=rng.randrange(8)) for _ in words])
    regions = import_regions(desc)
    await env.submit([desc, image.store_forces(new_store(env)), image.fence(True)], model_stop=0)
    start = env.cycle
    while sum(1 for address, _ in env.read_log if regions[0][0] <= address < regions[0][1]) < 40:
        assert env.cycle - start < 40000, "import reads did not start"
        await ClockCycles(env.dut.clk, 4)
    return desc


async def clean_step(env, buffers):
    words = [env.rng.randrange(ATOMS) for _ in range(77)]
    imp = new_import(env, words, [record_value(env.rng, flags=env.rng.randrange(8)) for _ in words])
    await run_ring(env, [short_run(buffers), imp, image.store_forces(new_store(env)), image.fence(True)])


@cocotb.test()
async def import_abort_then_step(dut):
    """Abort in mid-import; the accumulators are cleared and the next ring is correct."""
    env, box, nlist, buffers = await bench(dut, seed=69)
    await start_long_import(env)
    await env.abort()
    await finish_abort(env)
    await env.check_registers()
    await clean_step(env, buffers)
    await env.finish()


async def reset_now(env, label):
    """Reset with a register read in the first cycle after it, then the sweep."""
    async def first_read():
        return await env.axil.read(model.OFFSET["ID"], 4)

    task, handshake = await env.reset(cycles=12, first_access=first_read)
    resp = await task
    assert handshake["ar"], "%s: first-cycle read not accepted in that cycle" % label
    assert resp.resp == AxiResp.OKAY and int.from_bytes(resp.data, "little") == 0x564D4401
    await env.wait_sweep()
    await env.check_registers()
    await env.write_reg("IRQ_ENABLE", model.IRQ_FENCE | model.IRQ_ERROR | model.IRQ_ABORT)


@cocotb.test()
async def import_reset_then_step(dut):
    """Reset in mid-import with an access in the first cycle after it, then loads and a clean step."""
    env, box, nlist, buffers = await bench(dut, seed=70)
    await start_long_import(env)
    await reset_now(env, "mid-import reset")
    await load_all(env, box, buffers)
    await clean_step(env, buffers)
    await env.finish()


def bank0_list(nlist, lists):
    """i-lists of bank-0 atoms holding only their bank-0 j entries."""
    out = []
    for i, j, classes in nlist.lists:
        if i % BANKS:
            continue
        keep = np.asarray(j) % BANKS == 0
        if keep.any():
            out.append((i, np.asarray(j)[keep], np.asarray(classes)[keep]))
        if len(out) == lists:
            break
    return water.NeighborList(out)


@cocotb.test()
async def import_and_run_back_to_back(dut):
    """IMPORT then RUN_PAIRS and the reverse, every j and record in bank 0.

    The order is seen on m_axi: the run's first list read must come after
    the last beat of every import read, and the import's first read after
    the last beat of every list read.
    """
    env, box, nlist, buffers = await bench(dut, seed=71)
    rng = env.rng
    part = bank0_list(nlist, 40)
    address, lists, npairs = scenario.write_list(env.memory, env.alloc, part)
    run = image.run_pairs(address, lists, npairs)
    # The list is read in whole beats, and the import's buffers may follow
    # its last beat at once.
    list_region = [(address, address + image.beats(2 * (2 * lists + npairs)) * image.BEAT_BYTES)]
    env.log.info("bank 0 list: %d lists, %d pairs", lists, npairs)
    bank = [a for a in range(ATOMS) if a % BANKS == 0]

    wrong = []
    for import_first in (True, False):
        words = [rng.choice(bank) for _ in range(600)]
        imp = new_import(env, words, [record_value(rng, flags=rng.choice((0, 0, 0, 4))) for _ in words])
        descs = [imp, run] if import_first else [run, imp]
        monitor = ReadMonitor(env)
        await run_ring(env, descs + [image.store_forces(new_store(env)), image.fence(True)],
                       timeout=env.step_timeout(npairs, 2000))
        monitor.stop()
        list_reads = monitor.within(list_region)
        import_reads = monitor.within(import_regions(imp))
        assert list_reads and import_reads
        assert all(b[2] is not None for b in list_reads + import_reads), "a read burst did not complete"
        env.log.info("import reads at cycles %d to %d, list reads at %d to %d",
                     min(b[1] for b in import_reads), max(b[2] for b in import_reads),
                     min(b[1] for b in list_reads), max(b[2] for b in list_reads))
        if import_first:
            last, first = max(b[2] for b in import_reads), min(b[1] for b in list_reads)
            if first <= last:
                wrong.append("list read at cycle %d before the import's last beat at %d" % (first, last))
        else:
            last, first = max(b[2] for b in list_reads), min(b[1] for b in import_reads)
            if first <= last:
                wrong.append("import read at cycle %d before the list's last beat at %d" % (first, last))
    assert not wrong, "; ".join(wrong)
    await env.finish()
