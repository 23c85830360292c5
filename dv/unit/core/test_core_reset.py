"""Reset under traffic: rst_ni asserted between clock edges in the middle of a SHA-512 block,
of a dual-lane SHA-256 block and of a squeeze with output backpressure; after each reset the
core is idle with no output pending and the next jobs are correct."""

import cocotb

from core_env import CoreEnv


async def clean_jobs(env, job):
    rng = env.rng
    env.sha2_job("sha512", rng.randbytes(200), job)
    env.dual_job("sha256", rng.randbytes(90), "sha256", rng.randbytes(130), job + 1, job + 2)
    env.keccak_job("shake256", rng.randbytes(150), job + 3, 300)
    await env.drain()


@cocotb.test()
async def test_core_reset(dut):
    env = CoreEnv(dut, seed=505, ready_prob=0.8)
    await env.start()
    rng = env.rng
    # 1: reset in the middle of SHA-512 block 1.
    env.sha2_job("sha512", rng.randbytes(500), 1)
    await env.loop.wait_for(lambda: env.seq.taken_count >= 2, 5000, "SHA-512 block 1 taken")
    await env.loop.cycles(37)
    await env.reset(3, mid_cycle=True)
    await clean_jobs(env, 2)
    # 2: reset in the middle of a dual-lane block.
    env.dual_job("sha256", rng.randbytes(300), "sha224", rng.randbytes(200), 6, 7)
    await env.loop.wait_for(lambda: env.seq.taken_count >= 2, 5000, "dual block 1 taken")
    await env.loop.cycles(23)
    await env.reset(2, mid_cycle=True)
    await clean_jobs(env, 8)
    # 3: reset while a long XOF output is stalled by backpressure.
    env.sb.ready_prob = 0.2
    start = env.sb.words
    env.keccak_job("shake128", rng.randbytes(20), 12, 600)
    await env.loop.wait_for(lambda: env.sb.words >= start + 30, 20000, "XOF output")
    await env.reset(4, mid_cycle=True)
    env.sb.ready_prob = 0.8
    await clean_jobs(env, 13)
    env.finish()
