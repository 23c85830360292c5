"""Dual-lane SHA-224/256: pairs with different lengths (one lane continuing alone), including
pairs where one lane's length field spills into an extra block while the other finishes, and
the shorter lane's digest copy taken between the other lane's blocks or at the end."""

import cocotb

from core_env import CoreEnv


@cocotb.test()
async def test_core_dual(dut):
    env = CoreEnv(dut, seed=303, ready_prob=0.6, sqz_gap=0.3, cmd_gap=0.1, bb_gap=0.1)
    await env.start()
    rng = env.rng
    pairs = [(55, 56), (56, 55), (0, 64), (64, 0), (119, 120), (1, 200), (300, 63),
             (55, 55), (128, 127)]
    pairs += [(rng.randrange(600), rng.randrange(600)) for _ in range(6)]
    job = 0
    for i, (n0, n1) in enumerate(pairs):
        alg0 = rng.choice(("sha224", "sha256"))
        alg1 = rng.choice(("sha224", "sha256"))
        env.dual_job(alg0, rng.randbytes(n0), alg1, rng.randbytes(n1), job % 16,
                     (job + 1) % 16, digest_early=bool(i % 2))
        job += 2
        if rng.random() < 0.3:
            env.clear()
        await env.drain()
    env.log.info("dual: %d pairs", len(pairs))
    if env.sb.chunks_done != 2 * len(pairs):
        env.loop.error(f"{env.sb.chunks_done} chunks, expected {2 * len(pairs)}")
    env.finish()
