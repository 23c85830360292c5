"""Random chain jobs back to back: SHA-256, SHA-512 and SHAKE256 most often, every other
algorithm too (lane 1 buffer: SHA-224/256 only), random template lengths up to one block with
its padding, counter widths 1..4 at one or two offsets, feedback of 1..digest bytes at random
offsets (overlaps with the counter included), random step counts, random ready on the pass and
message channels, template and feedback gaps and feedback latency."""

import cocotb

from cts_env import CtsEnv
from cts_job import random_job

LANE0_ALGS = ("sha256", "sha512", "shake256") * 3 + (
    "sha224", "sha384", "sha512_224", "sha512_256", "sha3_224", "sha3_256", "sha3_384",
    "sha3_512", "shake128")
LANE1_ALGS = ("sha256", "sha256", "sha224")


@cocotb.test()
async def test_cts_chain_random(dut):
    env = CtsEnv(dut, seed=1201)
    await env.start()
    algs = LANE0_ALGS if env.tmpl_words >= 8 else LANE1_ALGS
    jobs = 60
    for k in range(jobs):
        job = random_job(env.rng, k, env.rng.choice(algs))
        await env.run_job(job)
    await env.wait_quiet()
    env.log.info("random: %d jobs, %d passes, %d message words", env.ctrl.jobs_done,
                 env.ctrl.passes, env.ctrl.words)
    if env.ctrl.jobs_done != jobs:
        env.loop.error(f"{env.ctrl.jobs_done} jobs ended, {jobs} started")
    env.finish()
