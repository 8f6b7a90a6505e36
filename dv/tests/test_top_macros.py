# =============================================================================
# test_top_macros.py : small build tiled onto the macro models
# =============================================================================
# The macro models drive read data unknown after every cycle without a read,
# so a unit that samples a RAM late fails here.

import cocotb

import vmd_env
from test_top_abort import finish_abort, loaded, start_long_run, wait_issued
from test_top_ring import busy_through_last_run
from vmd_model import image, model, scenario

ATOMS = 512
PAIRS = 6000


def check_macro_mapping(dut):
    """Every kind of RAM of the block sits on macros in this build."""
    pipe = dut.g_pipe[0].u_force_pipe
    rams = {
        "atom bank": dut.u_atom_store.g_bank[0].u_ram,
        "dispersion slots": pipe.u_lane_disp.u_ram,
        "electrostatic slots": pipe.u_lane_elec.u_ram,
        "type table": pipe.u_type_table.u_ram,
        "accumulator bank": dut.u_scatter.g_bank[0].u_accum.u_ram,
        "landing RAM": dut.u_dma.u_rd.u_landing,
    }
    for name, ram in rams.items():
        assert hasattr(ram, "g_macro"), f"{name} is not tiled onto macros"


@cocotb.test()
async def abort_then_two_runs(dut):
    """Loads, a run cut by an abort, then a step of two back-to-back runs, bit-exact.

    Every channel has random backpressure.
    """
    check_macro_mapping(dut)
    env = await vmd_env.make_env(dut, backpressure=0.3)
    box, nlist, table_set = vmd_env.water_case(ATOMS, 41)
    nlist = vmd_env.leading_lists(nlist, PAIRS)

    # Loads, then a run that the abort cuts
    buffers = await env.write_inputs(box, table_set, [nlist])
    await env.set_box(box.box_reg)
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)
    npairs = await start_long_run(env, box, buffers)
    issued = await wait_issued(env, 0.5, npairs)
    env.log.info("abort after %d of %d pairs", issued, npairs)
    await env.abort(runs_cut=1)
    await finish_abort(env)
    await env.clear_irq(model.IRQ_ABORT)
    await env.check_registers()

    # Whole step in two runs
    half = len(nlist.lists) // 2
    lists = [vmd_env.water.NeighborList(nlist.lists[:half]), vmd_env.water.NeighborList(nlist.lists[half:])]
    await env.write_reg("CNT_CTRL", 1)
    await env.step(box, table_set, lists)
    store = env.model.stores[-1]
    assert store.forces.sum(axis=0).tolist() == [0, 0, 0], "forces do not sum to zero"
    issued = await env.reg("CNT_ISSUE")
    assert issued == nlist.npairs, "CNT_ISSUE %d for %d pairs" % (issued, nlist.npairs)
    await env.finish()


@cocotb.test()
async def last_run_busy(dut):
    """STATUS.BUSY stays set through a RUN_PAIRS handed over last, whose forces are then stored bit-exact."""
    check_macro_mapping(dut)
    env, box, nlist, table_set, buffers = await loaded(dut, 42)
    await busy_through_last_run(env, buffers)
    await env.finish()
