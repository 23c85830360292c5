"""Rejection-sampler unit test (hce_sampler).

Kill at random points: no word in or after the kill cycle, the output before it a prefix of the
expected bytes, input drained, and the next job unaffected.
"""

import cocotb

import hce_sample_model as m
from sampler_env import new_env


@cocotb.test()
async def test_kill(dut):
    """Kill at random points: no word in or after the kill cycle, the output before it a
    prefix of the expected bytes, input drained, and the next job unaffected."""
    env = await new_env(dut, 4)
    rng = env.rng
    for i in range(12):
        seed = rng.randbytes(34)
        g, w, q, cb = rng.choice(((12, 12, m.ML_KEM_Q, 2), (24, 23, m.ML_DSA_Q, 4),
                                   (4, 4, 15, 4)))
        got, _ = await env.run_job("shake128", seed, g, w, q, 256, cb, kill_at=rng.randint(0, 90),
                                   out_stall=0.3)
        exp = m.sample_bytes("shake128", seed, g, w, q, 256, cb)
        assert exp.startswith(got), "output before the kill is not a prefix"
        await env.check_job("shake128", seed[::-1], 12, 12, m.ML_KEM_Q, rng.randint(1, 256), 2)
