"""Spill: on-chip limits 2 and 3 (from the descriptor's stack_limit, from tree_limit_i and the
smaller of both) on trees that need up to 7 live entries, with spill-read data delayed by a slow
write response (the read waits for spill_seq_ok) and by read latency; checks the burst layout,
the scratch address of each depth, the spill sequence number of every spill read, and the
roots. A limit of 1 is taken as 2."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256, ALG_SHA512, ALG_SHAKE256


@cocotb.test()
async def test_tree_spill(dut):
    env = TreeEnv(dut, seed=303)
    await env.start()
    rng = env.rng
    cases = [
        # (alg, leaves, node_len, stack_limit, tree_limit)
        (ALG_SHA256, 5, 32, 2, 0),
        (ALG_SHA256, 7, 32, 2, 0),
        (ALG_SHA256, 8, 16, 0, 2),
        (ALG_SHA256, 33, 24, 3, 0),
        (ALG_SHA256, 63, 32, 0, 3),
        (ALG_SHA512, 21, 64, 3, 2),
        (ALG_SHAKE256, 45, 64, 2, 3),
        (ALG_SHA256, 64, 32, 1, 0),
        (ALG_SHA256, 100, 32, 0, 4),
    ]
    spills = 0
    reads = 0
    for i, (alg, n, nl, sl, tl) in enumerate(cases):
        # Slow BRESPs and slow spill reads on every other job.
        if i % 2:
            env.out.bresp_lat = (60, 200)
            env.seq.spill_lat = (30, 120)
        else:
            env.out.bresp_lat = (5, 60)
            env.seq.spill_lat = (4, 30)
        spec = random_spec(rng, alg, n, node_len=nl)
        job = TreeJob(spec, job_id=i, src_addr=0x4000 + rng.randrange(64),
                      scratch_addr=0xA0000 + 0x1000 * i, stack_limit=sl)
        s0 = env.out.spills
        r0 = env.seq.spill_reads
        await env.run_job(job, tree_limit=tl)
        limit = min(x for x in (sl, tl, 64) if x) if (sl or tl) else 64
        limit = max(limit, 2)
        if spec.max_live() > limit and env.out.spills == s0:
            env.loop.error(f"case {i}: {spec.max_live()} live entries, limit {limit}, no spill")
        if env.seq.spill_reads - r0 != env.out.spills - s0:
            env.loop.error(f"case {i}: {env.out.spills - s0} spills, "
                           f"{env.seq.spill_reads - r0} spill reads")
        spills += env.out.spills - s0
        reads += env.seq.spill_reads - r0
    env.loop.log.info("spill bursts %d, spill reads %d", spills, reads)
    if spills < 20:
        env.loop.error(f"only {spills} spill bursts")
    env.loop.check()
