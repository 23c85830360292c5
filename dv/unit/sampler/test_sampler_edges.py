"""Rejection-sampler unit test (hce_sampler).

Every g with w = 1, w = g and a random w, q = 1, q = 2^w and a random q; N ending mid-word, at a
word end and exactly at a rate-block end; both XOFs and both sizes.
"""

import cocotb

import hce_sample_model as m
from sampler_env import new_env


@cocotb.test()
async def test_edges(dut):
    """Every g with w = 1, w = g and a random w, q = 1, q = 2^w and a random q; N ending
    mid-word, at a word end and exactly at a rate-block end; both XOFs and both sizes."""
    env = await new_env(dut, 2)
    rng = env.rng
    for g in m.GROUP_BITS:
        for w in sorted({1, g, rng.randint(1, g)}):
            # q = 1 keeps one candidate in 2^w: only where the stream stays short (w <= 8).
            qs = {1 << w, rng.randint(1, 1 << w)} | ({1} if w <= 8 else set())
            for q in sorted(qs):
                alg = rng.choice(("shake128", "shake256"))
                cb = 4 if q > (1 << 16) else rng.choice((2, 4))
                # With q = 2^w every candidate is kept: N = candidates of one block ends at
                # the block end (capped by the limit), N - 1 and a small N end mid-word.
                per_block = (m.RATE[alg] * 8) // g
                if q == (1 << w) and per_block <= m.COEF_MAX and (m.RATE[alg] * 8) % g == 0:
                    ns = [per_block, per_block - 1]
                else:
                    ns = [rng.randint(1, 40), rng.randint(200, m.COEF_MAX)]
                if q == 1:
                    ns = [rng.randint(1, max(1, 4096 >> w))]  # 1 in 2^w kept
                for n in ns:
                    seed = rng.randbytes(rng.randint(0, 80))
                    await env.check_job(alg, seed, g, w, q, n, cb, in_gap=0.1, out_stall=0.1)
    # N = 1024 at 4 bytes, and N = 1.
    await env.check_job("shake128", b"max", 16, 16, 1 << 16, m.COEF_MAX, 4)
    await env.check_job("shake128", b"one", 24, 23, m.ML_DSA_Q, 1, 4)
