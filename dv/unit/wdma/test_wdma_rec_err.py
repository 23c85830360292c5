"""A failed completion-record write halts the queue (cw_halt), logs its error records (the
job's own for a non-OK status, then the record-write marker), releases the job id and
reservation, leaves cq_tail unchanged and closes the queue's CQ: every later completion of the
queue, issued behind it or not, is released the same way without moving cq_tail. Several
records of a queue are in flight (BRESP latency up to 30 cycles).
"""

import cocotb

from tb_wdma import NUM_QUEUES, WdmaEnv, small_config


def length_fn(rng):
    return rng.randint(0, 300)


@cocotb.test()
async def test_wdma_rec_err(dut):
    env = WdmaEnv(dut, seed=0x5EED_0103, aw_ready_p=0.9, w_ready_p=0.9, lat=(2, 30),
                  rec_err_p=0.04)
    await env.start()
    env.plan_jobs(60 if small_config() else 160, length_fn)
    env.plan_direct(8)
    await env.run(max_cycles=300_000)
    closed = [q for q in range(NUM_QUEUES) if env.closed_at[q] is not None]
    later = sum(env.closed_ev[q]["done"] for q in closed)
    dut._log.info("records %d, failed record writes %d, closed queues %s, completions released"
                  " after a close %d", env.axi.rec_bursts, env.rec_b_err, closed, later)
    assert closed and len(env.got["halt"]) == len(closed)
    assert later > 0, "no completion of a closed queue exercised"
