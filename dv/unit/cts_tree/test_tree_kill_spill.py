"""Kill in the cycle a spill burst would start: jobs of 12 to 40 leaves at the on-chip limit 2,
each killed in the cycle in which the stack controller, in its spill state with the output
sub-unit idle, would start the spill burst of its oldest on-chip entry. A kill drops the job at
once: no spill burst of the killed job may start in or after the kill cycle (a burst started
after its job ended would be counted by the sequencer while a cluster that drops the killed
job's words outside an open burst never passes it, and the core's spill count would drift from
the write DMA's). After each kill: idle, no burst header of the killed job, the sequencer's
spill count equal to the bursts seen, and the next job's root right."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256

ST_RUN = 1
ST_SPILL = 2


class SpillKillArm:
    """Requests the kill for the cycle after one in which the controller decides to enter its
    spill state while the output sub-unit is idle: the spill starts in that next cycle."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.state_q = dut.u_ctl.state_q
        self.state_d = dut.u_ctl.state_d
        self.out_busy = dut.out_busy
        self.skip = 0
        self.armed = False
        self.fired_at = None

    def reset(self):
        self.armed = False

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if not self.armed:
            return
        if (int(self.state_q.value) == ST_RUN and int(self.state_d.value) == ST_SPILL and
                int(self.out_busy.value) == 0):
            if self.skip:
                self.skip -= 1
                return
            self.env.ctl.kill_req = True
            self.armed = False
            self.fired_at = cycle + 1


@cocotb.test()
async def test_tree_kill_spill(dut):
    env = TreeEnv(dut, seed=515)
    await env.start()
    rng = env.rng
    loop = env.loop
    arm = loop.add(SpillKillArm(env))
    for i in range(8):
        n = rng.randint(12, 40)
        spec = random_spec(rng, ALG_SHA256, n, node_len=32)
        job = TreeJob(spec, job_id=i & 0xF, src_addr=0x6000 + rng.randrange(64),
                      scratch_addr=0xD0000, stack_limit=2)
        await env.wait_idle()
        env.seq.start(job)
        env.core.start(job)
        env.out.start(job)
        arm.skip = rng.randint(0, 3)
        arm.fired_at = None
        arm.armed = True
        env.ctl.start_req = job
        await loop.wait_for(lambda: arm.fired_at is not None and loop.cycle > arm.fired_at,
                            20000 + 2000 * n, "spill start")
        spills_at_kill = env.out.spills
        await loop.cycles(1)
        await env.wait_idle()
        env.seq.job = None
        env.core.job = None
        env.out.job = None
        if env.out.spills != spills_at_kill:
            loop.error(f"job {i}: {env.out.spills - spills_at_kill} spill burst(s) started "
                       f"in or after the kill cycle")
        if int(dut.u_ctl.spill_cnt_q.value) != env.out.issued:
            loop.error(f"job {i}: spill count {int(dut.u_ctl.spill_cnt_q.value)}, "
                       f"bursts seen {env.out.issued}")
        spec = random_spec(rng, ALG_SHA256, rng.randint(5, 20), node_len=24)
        await env.run_job(TreeJob(spec, job_id=(i + 1) & 0xF, stack_limit=2))
    loop.check()
