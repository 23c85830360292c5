"""Rejection-sampler unit test (hce_sampler).

Cover points: every kept count per word, 0 to the maximum, for every g (runs last and adds
directed jobs for bins the earlier tests left empty).
"""

import cocotb

import hce_sample_model as m
from sampler_env import COVER, MAX_KEPT, new_env


@cocotb.test()
async def test_cover_kept_counts(dut):
    """Cover points: every kept count per word, 0 to the maximum, for every g (runs last and
    adds directed jobs for bins the earlier tests left empty)."""
    env = await new_env(dut, 6)
    rng = env.rng
    # Directed fill: q near 2^(w-1) gives every count with some probability.
    for g in m.GROUP_BITS:
        tries = 0
        while any(v == 0 for v in COVER[g].values()) and tries < 40:
            w = g
            q = (1 << w) // 2
            cb = 4
            await env.check_job("shake128", rng.randbytes(34), g, w, q, m.COEF_MAX, cb)
            tries += 1
    missing = {g: [n for n, v in COVER[g].items() if v == 0] for g in MAX_KEPT}
    dut._log.info("kept-per-word bins: %s", {g: dict(COVER[g]) for g in COVER})
    assert all(not v for v in missing.values()), f"empty cover bins {missing}"
