"""Tree sizes 1, 2, 3, 5, 7, 8, 16 and 33 with SHA-256, node_len 16, 24, 32, random template
lengths and child, height and index offsets, random read, message, feedback and output
stalls; every root against tree_model (RFC 6962 section 2.1 with hashlib)."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256


@cocotb.test()
async def test_tree_sizes(dut):
    env = TreeEnv(dut, seed=101)
    await env.start()
    job_id = 0
    for n in (1, 2, 3, 5, 7, 8, 16, 33):
        for nl in (16, 24, 32):
            spec = random_spec(env.rng, ALG_SHA256, n, node_len=nl)
            job = TreeJob(spec, job_id=job_id & 0xF, src_addr=0x1000 + env.rng.randrange(64),
                          scratch_addr=0x80000 + 64 * env.rng.randrange(16))
            job_id += 1
            await env.run_job(job)
    env.loop.check()
