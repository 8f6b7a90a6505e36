# =============================================================================
# test_top_perf.py : pipeline utilization and gaps between runs
# =============================================================================

import cocotb
import numpy as np

import vmd_env
from vmd_model import image, scenario
from vmd_model import system as water

ATOMS = 768


@cocotb.test()
async def utilization_back_to_back(dut):
    """Four short RUN_PAIRS back to back: utilization and the gap between them."""
    env = await vmd_env.make_env(dut, backpressure=0)
    box, nlist, table_set = vmd_env.water_case(ATOMS, 12)
    buffers = await env.write_inputs(box, table_set, [])
    await env.set_box(box.box_reg)
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)

    rng = np.random.default_rng(env.seed)
    parts = water.split_for_runs(water.shuffle_lists(nlist, rng), 8)[:4]
    descs = []
    for part in parts:
        address, count, npairs = scenario.write_list(env.memory, env.alloc, part)
        descs.append(image.run_pairs(address, count, npairs))
    store = env.alloc.alloc(scenario.store_size(box.count))
    env.prepare_store(store, box.count)
    descs += [image.store_forces(store), image.fence(True)]

    await env.write_reg("CNT_CTRL", 1)
    npairs = sum(p.npairs for p in parts)
    await env.submit(descs)
    await env.wait_fence(env.step_timeout(npairs, npairs // 16))
    counters = await env.read_counters()
    env.check_stores()
    assert counters["CNT_ISSUE"] == npairs, "CNT_ISSUE %d for %d pairs" % (counters["CNT_ISSUE"], npairs)
    vmd_env.check_targets(env, "four back-to-back runs of %d pairs" % (npairs // 4), counters,
                          {"utilization": "the runs hold half of one list, and the target is stated for whole runs"})
    await env.check_registers()
    await env.finish()
