"""Random mix on a fixed seed: 60 jobs of random algorithm (SHA-256, SHA-512, SHAKE256), 1 to
70 leaves, node_len, template, offsets, prefix, on-chip limit (none, 2, 3, 5), stall and latency
settings per job; one job in eight killed at a random cycle, one in four with a one-bit
injection into the node stack, the scrubber on for some. Every job that is not killed gives
the model's root; every kill leaves the unit idle."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256, ALG_SHA512, ALG_SHAKE256


@cocotb.test()
async def test_tree_random(dut):
    env = TreeEnv(dut, seed=808)
    await env.start()
    rng = env.rng
    loop = env.loop
    roots = 0
    kills = 0
    for i in range(60):
        alg = rng.choice([ALG_SHA256, ALG_SHA256, ALG_SHA512, ALG_SHAKE256])
        n = rng.choice([1, 2, 3, rng.randint(4, 20), rng.randint(21, 70)])
        spec = random_spec(rng, alg, n, node_len=rng.choice([None, rng.randint(1, 64)]))
        job = TreeJob(spec, job_id=i & 0xF, src_addr=0x1_0000 + rng.randrange(4096),
                      scratch_addr=0x40_0000 + 64 * rng.randrange(64),
                      stack_limit=rng.choice([0, 0, 2, 3, 5]))
        env.seq.cmd_ready_p = rng.choice([0.3, 0.7, 1.0])
        env.seq.gap_p = rng.choice([0.0, 0.2, 0.5])
        env.seq.lat = rng.choice([(1, 4), (4, 30), (20, 80)])
        env.core.pass_ready_p = rng.choice([0.2, 0.5, 1.0])
        env.core.pad_ready_p = rng.choice([0.3, 0.7, 1.0])
        env.core.lat = rng.choice([(0, 2), (1, 12), (30, 90)])
        env.out.ready_p = rng.choice([0.2, 0.7, 1.0])
        env.out.bresp_lat = rng.choice([(1, 10), (5, 60), (50, 300)])
        env.ras.scrub = rng.choice([0, 0, (1 << 16) | rng.randint(1, 8)])
        tree_limit = rng.choice([0, 0, 2, 4])
        if rng.random() < 0.25:
            env.ras.arm(0, rng.randrange(72))
        if rng.random() < 0.125 and n > 1:
            kills += 1
            env.dut.tree_limit_i.value = tree_limit
            await env.wait_idle()
            env.last_job = job
            env.seq.start(job)
            env.core.start(job)
            env.out.start(job)
            env.ctl.start_req = job
            await loop.cycles(rng.randint(1, 60 * n))
            await env.kill_job()
            continue
        await env.run_job(job, tree_limit=tree_limit)
        roots += 1
    env.ras.scrub = 0
    loop.log.info("%d roots, %d kills, %d spill bursts, %d injections fired, %d corrected "
                  "events", roots, kills, env.out.spills, len(env.ras.fired), len(env.ras.corr))
    if len(env.ras.fired) < 8:
        loop.error(f"only {len(env.ras.fired)} injections fired")
    if env.ras.uncorr:
        loop.error(f"uncorrectable events without a two-bit injection: {env.ras.uncorr[:4]}")
    loop.check()
