"""Rejection-sampler unit test (hce_sampler).

Heavy output stalls and input gaps on random parameter sets.
"""

import cocotb

import hce_sample_model as m
from sampler_env import new_env


@cocotb.test()
async def test_backpressure(dut):
    """Heavy output stalls and input gaps on random parameter sets."""
    env = await new_env(dut, 3)
    rng = env.rng
    for _ in range(30):
        g = rng.choice(m.GROUP_BITS)
        w = rng.randint(max(1, g - 4), g)
        q = rng.randint(max(1, (1 << w) // 3), 1 << w)
        cb = 4 if q > (1 << 16) else rng.choice((2, 4))
        n = rng.randint(1, 300)
        await env.check_job(rng.choice(("shake128", "shake256")), rng.randbytes(34), g, w, q,
                            n, cb, in_gap=rng.choice((0.0, 0.3, 0.7)),
                            out_stall=rng.choice((0.0, 0.5, 0.9)))
