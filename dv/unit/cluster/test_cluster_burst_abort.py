"""test_cluster_burst_abort: a dual-lane pair where one lane's STATUS word waits in the
controller's status register while the other lane's output burst is open, and the burst's lane
is aborted inside that burst. Expected by the specification: the aborted job ends ABORTED, the
other job ends OK, and the cluster keeps going (no hang). The trigger watches the cluster's
burst and status registers (the same nets the bound checker uses) to hit the window."""

import cocotb

from cluster_env import ClusterEnv
from tb_cycle_loop import reader
from hce_codes import ST_ABORTED


class Trigger:
    def __init__(self, env):
        top = env.dut.u_cluster.u_out  # the output mux and register
        self.env = env
        self.r_open = reader(top.burst_open_q)
        self.r_bjob = reader(top.burst_job_q)
        self.r_sval = reader(top.ctrl_out_status_valid)
        self.r_sts = reader(top.ctrl_out_status)
        self.armed = False
        self.jobs = []
        self.fired = 0
        self.both = 0
        self.sval = 0

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.r_sval() and self.r_open():
            self.both += 1
        if self.r_sval():
            self.sval += 1
        if not self.armed or not self.r_open() or not self.r_sval():
            return
        sts_job = (self.r_sts() >> 93) & 0xF   # hce_out_word_t.job_id
        bjob = self.r_bjob()
        if sts_job == bjob:
            return
        for job in self.jobs:
            if job.job_id == bjob and job.lane is not None:
                job.exp_status = ST_ABORTED
                self.env.abort(job.lane)
                self.armed = False
                self.fired += 1
                self.env.log.info("cycle %d: abort lane %d inside its burst, STATUS of job %d "
                                  "waiting", cycle, job.lane, sts_job)


@cocotb.test()
async def test_cluster_burst_abort(dut):
    env = ClusterEnv(dut, seed=777, out_ready_prob=0.4, job_gap_prob=0.0, early_prob=0.0,
                     watchdog_cycles=2_000_000, stall_limit=5_000)
    trig = env.loop.add(Trigger(env))
    await env.start()
    rng = env.rng
    for i in range(300):
        length = rng.randrange(1, 300)
        # Lane 1 starts later and joins at the next block boundary: one block less for it
        # makes both lanes finish in the same block pair.
        a = env.make_job(rng.choice(("sha224", "sha256")), length + 64 * rng.randrange(1, 3))
        b = env.make_job(rng.choice(("sha224", "sha256")), length)
        a.force_lane = 0
        b.force_lane = 1
        trig.jobs = [a, b]
        trig.armed = True
        await env.run([a, b], max_cycles=100_000, what=f"pair {i}")
        if env.loop.errors:
            break
        if trig.fired >= 5:
            break
    env.log.info("trigger fired %d times, status+open %d cycles, status valid %d cycles",
                 trig.fired, trig.both, trig.sval)
    if trig.fired == 0:
        env.loop.error("the abort window (STATUS waiting beside an open burst) was never hit")
    env.finish()
