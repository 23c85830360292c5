"""Kill mid-job: jobs of 2 to 40 leaves, with and without spill (limit 2 or 3), killed at a
random cycle (before the first pass, during a message, waiting for feedback, during a spill
burst or a fill); feedback words may still arrive after the kill (dropped). After each kill the
tree sequencer goes idle, a spill burst already started is finished whole (the output model
checks its layout), and the next job's root is right (spill sequence numbers stay in step
with the write DMA's count)."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256, ALG_SHAKE256


@cocotb.test()
async def test_tree_kill(dut):
    env = TreeEnv(dut, seed=505)
    await env.start()
    rng = env.rng
    loop = env.loop
    for i in range(24):
        alg = ALG_SHAKE256 if i % 5 == 4 else ALG_SHA256
        n = rng.randint(2, 40)
        limit = rng.choice([0, 2, 3])
        spec = random_spec(rng, alg, n, node_len=32)
        job = TreeJob(spec, job_id=i & 0xF, src_addr=0x5000 + rng.randrange(64),
                      scratch_addr=0xB0000, stack_limit=limit)
        env.core.drop_fb_after_kill = bool(i % 2)
        await env.wait_idle()
        env.seq.start(job)
        env.core.start(job)
        env.out.start(job)
        env.ctl.start_req = job
        await loop.cycles(rng.randint(1, 40 * n))
        if env.core.root is not None:
            await loop.cycles(1)
        await env.kill_job()
        if env.out.burst is not None:
            loop.error("spill burst left unfinished after the kill")
        env.core.drop_fb_after_kill = False
        # The next job runs whole.
        spec = random_spec(rng, alg, rng.randint(1, 20), node_len=24)
        await env.run_job(TreeJob(spec, job_id=(i + 1) & 0xF, stack_limit=rng.choice([0, 2])))
    loop.check()
