"""A failed completion-record write halts the queue (cw_halt), logs its error records (the
job's own for a non-OK status, then the record-write marker), releases the job id and
reservation, leaves cq_tail unchanged and closes the queue's CQ: every later completion of the
queue, issued behind it or not, is released the same way without moving cq_tail. Several
records of a queue are in flight (BRESP latency up to 30 cycles).

test_wdma_rec_reopen: the same, then with no record failing any more a QCMD restart
(restart_i) of every closed queue and a second round of jobs: each reopened queue writes its
records from cq_tail on with the phase of the tail's pass (entry and phase checked per record),
cq_tail follows their BRESPs, and every event is as for an open queue.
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


class _Restart:
    """Extra agent of WdmaEnv.step: drives restart_i for one cycle."""

    def __init__(self, dut, mask):
        self.dut = dut
        self.mask = mask
        self.cycles = 0

    def edge(self, _s):
        pass

    def drive(self):
        self.dut.q_restart_i.value = self.mask if self.cycles == 0 else 0
        self.cycles += 1

    def sample(self):
        return None


@cocotb.test()
async def test_wdma_rec_reopen(dut):
    env = WdmaEnv(dut, seed=0x5EED_0113, aw_ready_p=0.9, w_ready_p=0.9, lat=(2, 30),
                  rec_err_p=0.12)
    await env.start()
    env.plan_jobs(60 if small_config() else 100, length_fn)
    await env.run(max_cycles=300_000)
    closed = [q for q in range(NUM_QUEUES) if env.closed_at[q] is not None]
    assert closed, "no queue closed"
    tails = {q: env.tail[q] for q in closed}
    ok_q = list(env.rec_ok_q)
    env.axi.rec_err_p = 0.0
    rst = _Restart(dut, sum(1 << q for q in closed))
    env._x = None
    for _ in range(4):
        await env.step(rst)
    for q in closed:
        env.reopen(q)
    ok_before = env.rec_b_ok
    env.plan_jobs(60 if small_config() else 160, length_fn)
    await env.run(max_cycles=600_000)
    after = {q: env.rec_ok_q[q] - ok_q[q] for q in closed}
    dut._log.info("closed and reopened queues %s (tails at the restart %s), records after it "
                  "%d, per reopened queue %s", closed, tails, env.rec_b_ok - ok_before, after)
    assert all(after.values()), "a reopened queue wrote no record"
