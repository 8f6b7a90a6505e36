# =============================================================================
# test_top_mix_faults.py : errors, aborts and resets in random rings
# =============================================================================

import logging
import os
import random

import cocotb

import vmd_env
from ring_faults import ERROR_KINDS, FaultRunner
from vmd_model import image

# Longer plans on more seeds run only on request:
#   make test-one T=top_mix_faults VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX    = os.environ.get("VMD_FULL_BOX") == "1"
CLEAN_RANGE = (2, 7)
SHORT_CLEAN = (0, 3)

ABORT_TARGETS = ("run", "run_groups", "build", "spread", "export", "import", "store_groups", "store", "load")
RESET_TARGETS = ("run", "run_groups", "build", "spread", "export", "import", "store_groups", "store")
NOT_LOADED    = ("atoms", "types", "slot", "list")
LOAD_ERRORS   = ("read_atoms", "read_types", "read_table")

# Cover points: the meeting-point rows and cause codes that each module's seed reaches
ERROR_ROWS = (
    "abort_held", "after_spread", "error_held", "error_spread_held", "groups_after_run", "groups_and_energy",
    "import_and_run", "overlap_groups_one", "run_after_import", "runs_same_atom", "store_after_run",
    "store_and_groups",
)
ERROR_CODES = (
    "AXI_READ", "AXI_WRITE", "INDEX", "LIST_FORMAT", "LIST_FULL", "NOT_LOADED",
)
DECODE_ROWS = (
    "after_spread", "error_spread_held", "export_after_add", "exports_overlap", "groups_after_run",
    "groups_and_energy", "import_and_run", "import_error", "load_while_runs", "overlap_groups_one",
    "run_after_groups", "run_after_groups_clear", "run_after_store_clear", "run_spread_run", "runs_same_atom",
    "spread_after_spread", "spread_beside_groups", "spread_beside_run", "store_after_run", "store_and_groups",
)
DECODE_CODES = (
    "AXI_READ", "BAD_OPCODE", "INDEX", "LIST_COUNT", "LIST_FORMAT", "MISALIGNED", "RANGE", "RESERVED",
)
ABORT_ROWS = (
    "abort_build", "abort_export_import", "abort_groups", "abort_in_abort", "abort_spread_held", "after_spread",
    "export_after_add", "exports_overlap", "groups_after_run", "groups_and_energy", "import_and_run",
    "load_while_runs", "overlap_groups_one", "reset_build", "reset_spread_held", "run_after_groups",
    "run_after_groups_clear", "run_after_store_clear", "runs_same_atom", "spread_beside_groups",
    "spread_beside_store", "store_after_run", "store_and_groups", "tail_in_sweep",
)


async def play(dut, seed, plan, clean=CLEAN_RANGE, rows=(), codes=()):
    """Each step of plan, then a clean ring compared in full. The meeting-point rows and cause codes given
    are cover points, which the seed must reach."""
    rng = random.Random(seed)
    env = await vmd_env.make_env(dut, seed=seed, backpressure=rng.uniform(0.1, 0.3), grid_patterns=True)
    env.log.info("fault rings on seed %d", seed)
    for channel in (env.axil.write_if, env.axil.read_if):
        channel.log.setLevel(logging.WARNING)
    env.log.info("grid sink: %s", env.grid.random_ready())
    runner = FaultRunner(env, seed)
    await runner.start()
    # the cover reached so far is logged also when a step fails
    try:
        for step, argument in plan:
            if step == "error":
                await runner.error(argument)
            elif step == "not_loaded":
                await runner.not_loaded(argument)
            elif step == "abort":
                await runner.abort(argument)
            elif step == "abort_anywhere":
                await runner.abort_anywhere(argument)
            elif step == "reset":
                await runner.reset(argument)
            else:
                raise ValueError(step)
            await runner.clean(rng.randrange(*clean))
    finally:
        reached, reached_codes = runner.cover.report("seed %d" % seed)
    await env.finish()
    missing = sorted(set(rows) - set(reached)) + sorted(set(codes) - set(reached_codes))
    assert not missing, "seed %d did not reach %s" % (seed, ", ".join(missing))
    return runner


def shuffled(items, seed):
    items = list(items)
    random.Random(seed).shuffle(items)
    return items


@cocotb.test()
async def errors_reads_writes_and_builds(dut):
    """AXI read and write errors on every kind of beat, build stops and NOT_LOADED of every input. The load
    errors come with the NOT_LOADED steps, which stop a load with a read error first."""
    kinds = [k for k in ERROR_KINDS if k.startswith(("read_", "write_", "index_", "format_")) or k == "list_full"]
    plan = [("error", kind) for kind in kinds if kind not in LOAD_ERRORS] + [("error", "built_index")]
    plan += [("not_loaded", what) for what in NOT_LOADED]
    await play(dut, 7002, shuffled(plan, 7002), clean=SHORT_CLEAN, rows=ERROR_ROWS, codes=ERROR_CODES)


async def full_plan(dut, seed):
    plan = [("error", kind) for kind in ERROR_KINDS] + [("error", "built_index")]
    plan += [("not_loaded", what) for what in NOT_LOADED]
    plan += [("abort", target) for target in ABORT_TARGETS] + [("abort_anywhere", 24)]
    plan += [("reset", target) for target in RESET_TARGETS]
    await play(dut, seed, shuffled(plan, seed))


@cocotb.test(skip=not FULL_BOX)
async def full_box_faults_a(dut):
    """Every fault kind, abort target and reset target in one random order."""
    await full_plan(dut, 7101)


@cocotb.test(skip=not FULL_BOX)
async def full_box_faults_b(dut):
    """The same on a second seed."""
    await full_plan(dut, 7102)


@cocotb.test(skip=not FULL_BOX)
async def full_box_faults_c(dut):
    """The same on a third seed."""
    await full_plan(dut, 7103)


@cocotb.test(skip=not FULL_BOX)
async def full_box_faults_d(dut):
    """The same on a fourth seed."""
    await full_plan(dut, 7104)


# -----------------------------------------------------------------------------
# Reduced cases of failures found by the random rings
# -----------------------------------------------------------------------------
@cocotb.test()
async def energy_of_run_before_store_groups(dut):
    """STORE_FORCES with clear, RUN_PAIRS with energy and virial, STORE_GROUPS, a second such RUN_PAIRS and
    STORE_FORCES: the trailer holds the totals of both runs, which STORE_GROUPS neither writes nor clears."""
    env = await vmd_env.make_env(dut, seed=7302, grid_patterns=True)
    env.log.info("seed %d", 7302)
    runner = FaultRunner(env, 7302)
    await runner.start()
    world = runner.world
    runs = [world.run(pairs, groups=False)[0] for pairs in (863, 814)]
    first, second = (image.Descriptor(run.word | 1 << image.ENERGY_BIT | 1 << image.VIRIAL_BIT) for run in runs)
    await runner.flush([world.store(True), first, world.store_groups(False), second, world.store(False)], [])
    await env.check_registers()
    await env.finish()


@cocotb.test()
async def energy_after_store_groups(dut):
    """The first loads with STORE_FORCES and STORE_GROUPS, a second STORE_GROUPS, then RUN_PAIRS with energy and
    virial, STORE_GROUPS and STORE_FORCES with clear: the trailer holds the run's energy, which STORE_GROUPS
    neither writes nor clears."""
    env = await vmd_env.make_env(dut, seed=7301, grid_patterns=True)
    runner = FaultRunner(env, 7301)
    await runner.start()
    world = runner.world
    await runner.flush([world.store_groups(False)], [])
    run, _ = world.run(561, groups=False)
    run = image.Descriptor(run.word | 1 << image.ENERGY_BIT | 1 << image.VIRIAL_BIT)
    await runner.flush([run, world.store_groups(False), world.store(True)], [])
    await env.check_registers()
    await env.finish()

