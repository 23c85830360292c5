"""The sequencer (hce_seq) and the tree sequencer together, as the cluster connects lane 0: the
template segment of a to_cts job and the tree sequencer's leaf and spill reads go through the
sequencer's command register and come back as words on seq_cts_*; nothing reaches the padding
unit. Trees of 1 to 33 leaves (SHA-256, SHA-512, SHAKE256, spill at limits 2 and 3), poisoned
beats (bus and ECC) in the template, a leaf read and a spill read answered with a kill, and
kills at random points; after each, both units go idle and the next job's root is right."""

import cocotb

from tree_env import TreeJob, random_spec
from tree_model import ALG_SHA256, ALG_SHA512, ALG_SHAKE256
from tree_seq_env import make_env


async def poisoned(env, job, cmd_n, beat, bus_err, tree_limit=0):
    """Run job with beat `beat` of command `cmd_n` poisoned: one poison report, the kill, idle."""
    loop = env.loop
    env.dut.tree_limit_i.value = tree_limit
    await env.wait_idle()
    env.last_job = job
    env.seq.start(job)
    env.core.start(job)
    env.out.start(job)
    env.seq.poison_at = (cmd_n, beat, bus_err)
    p0 = len(env.ctl.poisons)
    env.ctl.start_req = job
    await loop.cycles(1)
    await loop.wait_for(lambda: len(env.ctl.poisons) > p0, 40000, "poison report")
    await loop.cycles(2)
    await env.wait_idle()
    if len(env.ctl.poisons) != p0 + 1:
        loop.error(f"{len(env.ctl.poisons) - p0} poison reports")
    if env.core.root is not None:
        loop.error("a root after a poisoned read")
    env.seq.job = None
    env.core.job = None


@cocotb.test()
async def test_tree_seq(dut):
    env = make_env(dut, seed=707)
    await env.start()
    rng = env.rng
    loop = env.loop
    job_id = 0
    cases = [(ALG_SHA256, 1, 0), (ALG_SHA256, 2, 0), (ALG_SHA256, 5, 0), (ALG_SHA256, 33, 0),
             (ALG_SHA256, 33, 2), (ALG_SHA512, 9, 3), (ALG_SHAKE256, 21, 2),
             (ALG_SHAKE256, 7, 0)]
    for alg, n, limit in cases:
        spec = random_spec(rng, alg, n)
        await env.run_job(TreeJob(spec, job_id=job_id & 0xF, src_addr=0x1000 + rng.randrange(64),
                                  scratch_addr=0x80000, stack_limit=limit))
        job_id += 1
    # Poison in the template, in a leaf read, and in a read after the first spill.
    for cmd_n, limit in ((0, 0), (3, 0), (9, 2)):
        for bus_err in (1, 0):
            spec = random_spec(rng, ALG_SHA256, 16, node_len=32)
            await poisoned(env, TreeJob(spec, job_id=job_id & 0xF, stack_limit=limit), cmd_n,
                           0, bus_err)
            job_id += 1
            spec = random_spec(rng, ALG_SHA256, rng.randint(1, 12))
            await env.run_job(TreeJob(spec, job_id=job_id & 0xF, stack_limit=limit))
            job_id += 1
    # Kills at random points.
    for _ in range(8):
        spec = random_spec(rng, ALG_SHA256, rng.randint(2, 30), node_len=24)
        job = TreeJob(spec, job_id=job_id & 0xF, stack_limit=rng.choice([0, 2]))
        job_id += 1
        await env.wait_idle()
        env.last_job = job
        env.seq.start(job)
        env.core.start(job)
        env.out.start(job)
        env.ctl.start_req = job
        await loop.cycles(rng.randint(1, 1500))
        await env.kill_job()
        spec = random_spec(rng, ALG_SHA256, rng.randint(1, 12))
        await env.run_job(TreeJob(spec, job_id=job_id & 0xF))
        job_id += 1
    loop.log.info("read commands %d, spill reads %d, spill bursts %d, poison reports %d",
                  env.seq.commands, env.seq.spill_reads, env.out.spills, len(env.ctl.poisons))
    if len(env.ctl.poisons) != 6 or env.seq.spill_reads == 0:
        loop.error("the poison and spill cases did not all run")
    loop.check()
