"""Completion records of one queue in flight: zero-length jobs, all of queue 0, with every
record's BRESP 100 cycles after its write. The completion writer keeps CPL_PER_QUEUE (4)
records of the queue in flight (one AWID, so the BRESPs return in issue order and the CQ tail
moves in order); the test logs the records per 1,000 cycles and requires more than two records
per BRESP latency (one record in flight per queue gives at most one).
"""

import cocotb

from tb_wdma import CPL_PER_QUEUE, WdmaEnv, small_config

LAT = 100


@cocotb.test()
async def test_wdma_cpl_rate(dut):
    env = WdmaEnv(dut, seed=0x5EED_0108, aw_ready_p=1.0, w_ready_p=1.0, lat=LAT)
    env.out_gap_p = 0.0
    env.job_queues = [0]
    await env.start()
    n = 60 if small_config() else 150
    env.plan_jobs(n, lambda r: 0, irq_p=0.5)
    await env.run(max_cycles=100_000)
    rate = 1000.0 * env.rec_b_ok / env.cycle
    dut._log.info("records %d in %d cycles: %.1f per 1,000 cycles at a %d-cycle BRESP latency;"
                  " at most %d of the queue in flight", env.rec_b_ok, env.cycle, rate, LAT,
                  env.axi.max_rec_per_queue)
    assert env.axi.max_rec_per_queue == CPL_PER_QUEUE
    assert rate > 2 * 1000.0 / LAT, f"{rate:.1f} records per 1,000 cycles"
