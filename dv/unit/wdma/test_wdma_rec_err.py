"""A failed completion-record write halts the queue (cw_halt), logs an error record with the
record-write marker, releases the job id and reservation, and leaves cq_tail unchanged.
"""

import cocotb

from tb_wdma import WdmaEnv, small_config


def length_fn(rng):
    return rng.randint(0, 300)


@cocotb.test()
async def test_wdma_rec_err(dut):
    env = WdmaEnv(dut, seed=0x5EED_0103, aw_ready_p=0.9, w_ready_p=0.9, lat=(2, 30),
                  rec_err_p=0.2)
    await env.start()
    env.plan_jobs(40 if small_config() else 100, length_fn)
    env.plan_direct(8)
    await env.run(max_cycles=300_000)
    dut._log.info("records %d, failed record writes %d, halts %d", env.axi.rec_bursts,
                  env.rec_b_err, len(env.got["halt"]))
    assert env.rec_b_err > 0 and len(env.got["halt"]) == env.rec_b_err
