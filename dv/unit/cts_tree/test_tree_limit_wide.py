"""Limits above the node stack: the job's on-chip limit is the smallest non-zero of the
descriptor's stack_limit, the core's tree_limit_i and TREE_STACK_ENTRIES (64 here), so a
stack_limit or tree_limit of 65 to 255 is the stack size and a tree of at most 13 live entries
never spills (software need not give it a scratch buffer). Limits of 128 to 255 have bit 7
set: taken into a 7-bit compare they would read as 0 to 127 (130 as 2) and spill. Also a wide
stack_limit with a small tree_limit and the other way round (the small one stands)."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256


@cocotb.test()
async def test_tree_limit_wide(dut):
    env = TreeEnv(dut, seed=323)
    await env.start()
    rng = env.rng
    cases = [
        # (leaves, stack_limit, tree_limit, spills expected)
        (33, 130, 0, False),
        (33, 0, 130, False),
        (40, 200, 255, False),
        (17, 129, 0, False),
        (16, 65, 192, False),
        (33, 255, 3, True),
        (33, 3, 131, True),
    ]
    for i, (n, sl, tl, want_spill) in enumerate(cases):
        spec = random_spec(rng, ALG_SHA256, n, node_len=32)
        job = TreeJob(spec, job_id=i, src_addr=0x7000 + rng.randrange(64),
                      scratch_addr=0xE0000 + 0x1000 * i, stack_limit=sl)
        s0 = env.out.spills
        await env.run_job(job, tree_limit=tl)
        spills = env.out.spills - s0
        if want_spill and spills == 0:
            env.loop.error(f"case {i}: limits {sl}/{tl}, {spec.max_live()} live entries, no spill")
        if not want_spill and spills != 0:
            env.loop.error(f"case {i}: limits {sl}/{tl} (stack size 64), {spec.max_live()} live "
                           f"entries, {spills} spill bursts")
    env.loop.check()
