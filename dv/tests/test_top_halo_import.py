# =============================================================================
# test_top_halo_import.py : force import descriptors at the top level
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from cocotbext.axi.constants import AxiResp

import vmd_env
from test_top_halo import (
    ATOMS,
    BANKS,
    BIG_IMPORT,
    FORCE_HIGH,
    FORCE_LOW,
    FORCE_MASK,
    FORWARD_DEPTH,
    INDEX_FLAGS,
    RATE_LATENCY,
    RATE_OVERHEAD,
    RATE_TARGET,
    ReadMonitor,
    bench,
    check_contract,
    check_stopped_contract,
    contract_sums,
    expect_error,
    finish_abort,
    import_regions,
    load_all,
    new_import,
    new_store,
    record_value,
    run_ring,
    short_run,
)
from vmd_model import image, model, scenario
from vmd_model import system as water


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
