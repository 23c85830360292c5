"""SHA-256, SHA-512 and SHAKE256 block sizes: node_len 16, 24, 32 and 64 (up to the digest),
templates up to the longest the decode allows (two SHA-512 blocks minus the padding, one
SHAKE256 rate minus one), random child, height and index offsets, overlapping height and index
offsets, prefixes of zero and one block; 1 to 33 leaves. The first pass restores the midstate,
every later pass (SHA-2 and Keccak) starts from the core's midstate store (checked on every pass
descriptor)."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256, ALG_SHA512, ALG_SHAKE256, TMPL_MAX


@cocotb.test()
async def test_tree_algs(dut):
    env = TreeEnv(dut, seed=202)
    await env.start()
    rng = env.rng
    job_id = 3
    for alg in (ALG_SHA512, ALG_SHAKE256, ALG_SHA256):
        for nl in (16, 24, 32, 64):
            for tl in (None, TMPL_MAX[alg]):
                n = rng.choice([2, 3, 4, 6, 9, 17, 33])
                spec = random_spec(rng, alg, n, node_len=nl, tmpl_len=tl)
                job = TreeJob(spec, job_id=job_id & 0xF, src_addr=0x2000 + rng.randrange(256),
                              scratch_addr=0x90000)
                job_id += 1
                await env.run_job(job)
    # Height and index offsets that overlap the children and each other: index wins over
    # height, height over the children (the model applies them in that order).
    for alg in (ALG_SHA256, ALG_SHAKE256):
        spec = random_spec(rng, alg, 11, node_len=32, tmpl_len=80)
        spec.height_off = spec.child_off + 3
        spec.index_off = spec.child_off + 2
        job = TreeJob(spec, job_id=5, src_addr=0x3003)
        await env.run_job(job)
    env.loop.check()
