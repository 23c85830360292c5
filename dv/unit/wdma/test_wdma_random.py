"""Random jobs on all queues: unaligned destinations, partial words, 4 KiB splits, AXI
backpressure and reordered BRESPs; records, phase, CQ tail, interrupts and job-id release.
Direct completions from the queue manager are mixed in.
"""

import cocotb

from tb_wdma import WdmaEnv, small_config


def length_fn(rng):
    r = rng.random()
    if r < 0.05:
        return 0
    if r < 0.25:
        return rng.randint(1, 40)
    if r < 0.85:
        return rng.randint(40, 600)
    return rng.randint(600, 3000)


@cocotb.test()
async def test_wdma_random(dut):
    env = WdmaEnv(dut, seed=0x5EED_0101, aw_ready_p=0.7, w_ready_p=0.75, lat=(2, 60))
    await env.start()
    env.plan_jobs(60 if small_config() else 150, length_fn, cross_4k_p=0.25)
    env.plan_direct(10 if small_config() else 25)
    await env.run(max_cycles=400_000)
    crossing = sum(1 for j in env.jobs if j.data and j.dst // 4096 != (j.dst + len(j.data) - 1)
                   // 4096)
    dut._log.info("jobs %d (4 KiB-crossing %d), direct %d, data bursts %d, records %d, max "
                  "data writes outstanding %d, irq pulses %d, cycles %d", len(env.jobs),
                  crossing, env.total - len(env.jobs), env.axi.data_bursts, env.axi.rec_bursts,
                  env.axi.max_outstanding[0], len(env.got["irq"]), env.cycle)
    assert crossing > 0
    assert all(p in (0, 1) for p in env.phase)
    assert env.rec_b_err == 0 and not env.got["halt"]
