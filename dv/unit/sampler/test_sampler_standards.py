"""Rejection-sampler unit test (hce_sampler).

ML-KEM SampleNTT, ML-DSA RejNTTPoly and RejBoundedPoly (eta 2, 4) on random seeds, against the
standards' algorithms directly.
"""

import cocotb

import hce_sample_model as m
from sampler_env import new_env


@cocotb.test()
async def test_standards(dut):
    """ML-KEM SampleNTT, ML-DSA RejNTTPoly and RejBoundedPoly (eta 2, 4) on random seeds,
    against the standards' algorithms directly."""
    env = await new_env(dut, 1)
    rng = env.rng
    for _ in range(6):
        seed = rng.randbytes(32) + bytes([rng.randrange(4), rng.randrange(4)])
        got, _ = await env.run_job("shake128", seed, 12, 12, m.ML_KEM_Q, 256, 2,
                                   in_gap=0.2, out_stall=0.2)
        assert got == m.pack(m.sample_ntt(seed), 2), "SampleNTT"
        got, _ = await env.run_job("shake128", seed, 24, 23, m.ML_DSA_Q, 256, 4,
                                   in_gap=0.2, out_stall=0.2)
        assert got == m.pack(m.rej_ntt_poly(seed), 4), "RejNTTPoly"
        seed = rng.randbytes(66)
        for eta, q, cmap in ((2, 15, m.MAP_ETA2), (4, 9, m.MAP_ETA4)):
            cb = rng.choice((2, 4))
            got, _ = await env.run_job("shake256", seed, 4, 4, q, 256, cb, cmap,
                                       in_gap=0.1, out_stall=0.3)
            assert got == m.pack(m.rej_bounded_poly(seed, eta), cb), f"RejBoundedPoly eta {eta}"
