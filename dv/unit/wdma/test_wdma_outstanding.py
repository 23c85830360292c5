"""Write concurrency: with a long BRESP latency the write DMA keeps WR_OUTSTANDING data bursts
in flight, and each record still waits for every data BRESP of its job.
"""

import cocotb

from tb_wdma import WR_OUTSTANDING, WdmaEnv, small_config


@cocotb.test()
async def test_wdma_outstanding(dut):
    env = WdmaEnv(dut, seed=0x5EED_0104, aw_ready_p=1.0, w_ready_p=1.0, lat=(150, 200))
    env.out_gap_p = 0.0
    await env.start()
    env.plan_jobs(12 if small_config() else 24, lambda r: r.randint(1500, 4000), irq_p=1.0)
    await env.run(max_cycles=200_000)
    dut._log.info("data bursts %d, max outstanding data writes %d (WR_OUTSTANDING %d), cycles "
                  "%d", env.axi.data_bursts, env.axi.max_outstanding[0], WR_OUTSTANDING,
                  env.cycle)
    assert env.axi.max_outstanding[0] == WR_OUTSTANDING
