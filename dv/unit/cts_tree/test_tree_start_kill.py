"""A job start in the cycle of the previous job's end kill: the controller pulses the kill when
a lane's job ends and may accept the lane's next TREE job in the same cycle (the chain
sequencer's rule, too: a start in the cycle of a kill belongs to the next job). The tree
sequencer is idle then (its previous job is done), so the start must win: jobs of 1 to 24
leaves, with and without spill, each started in the end-kill cycle of the one before; every
root checked, idle after each."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256, ALG_SHAKE256


@cocotb.test()
async def test_tree_start_kill(dut):
    env = TreeEnv(dut, seed=525)
    await env.start()
    rng = env.rng
    loop = env.loop
    spec = random_spec(rng, ALG_SHA256, 6, node_len=32)
    await env.run_job(TreeJob(spec, job_id=0), kill_at_end=False)
    on_kill = env.on_kill
    for i in range(10):
        alg = ALG_SHAKE256 if i % 4 == 3 else ALG_SHA256
        n = rng.randint(1, 24)
        spec = random_spec(rng, alg, n, node_len=rng.choice([16, 32]))
        job = TreeJob(spec, job_id=(i + 1) & 0xF, src_addr=0x8000 + rng.randrange(64),
                      scratch_addr=0xF0000, stack_limit=rng.choice([0, 2, 3]))
        await env.wait_idle()
        # The end kill of the previous job drops nothing of the new one in the models.
        env.on_kill = lambda: env.kill_cycles.add(loop.cycle)
        env.seq.start(job)
        env.core.start(job)
        env.out.start(job)
        dones0 = len(env.ctl.dones)
        env.ctl.start_req = job
        env.ctl.kill_req = True
        await loop.cycles(2)
        env.on_kill = on_kill
        budget = 20000 + 2000 * n
        if n == 1:
            await loop.wait_for(lambda: len(env.ctl.dones) > dones0, budget, "done")
            got = bytes(env.out.root)
        else:
            await loop.wait_for(lambda: env.core.root is not None, budget, "root")
            got = env.core.root
        if got is None or got != spec.root():
            got = got or b""
            loop.error(f"job {i}: root {got.hex()} expected {spec.root().hex()} ({n} leaves)")
        await loop.wait_for(lambda: loop.cycle >= env.core.root_cycle, 10000, "core")
        await env.wait_idle()
        env.seq.job = None
        env.core.job = None
    loop.check()
