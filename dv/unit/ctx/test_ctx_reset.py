"""Reset under traffic: rst_ni asserted between two clock edges while every port saves and
restores and the scrub runs; afterwards no request is taken until the RAM is initialized
again, every slot is invalid, no report is pending, every word reads zero with no event, and
traffic runs clean against a fresh model. The RAM and the flops start from random values."""

import cocotb

from ctx_tb import NUM_CONTEXTS, NUM_CORES, CtxEnv, scrub_word


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_reset_under_traffic(dut):
    env = CtxEnv(dut, seed=71)
    await env.start()
    for round_ in range(2):
        for p in range(NUM_CORES):
            env.save(p, (p + round_) % NUM_CONTEXTS, gap_max=1)
            env.restore(p, (p + 1) % NUM_CONTEXTS, gap_max=1)
        await env.step(scrub=scrub_word(1, 1))
        for _ in range(40 + 13 * round_):
            await env.step(csr_slot=0 if env.cycle % 17 == 0 else None)
        await env.reset()
    # Fresh state: all slots read zero and invalid.
    for p in range(NUM_CORES):
        env.restore(p, p % NUM_CONTEXTS, words=range(64))
    await env.run_until_idle()
    assert env.user_evts == 0
    for p in range(NUM_CORES):
        env.save(p, p % NUM_CONTEXTS)
    await env.run_until_idle()
    for p in range(NUM_CORES):
        env.restore(p, (p + 1) % NUM_CORES % NUM_CONTEXTS)
    await env.run_until_idle()
    env.finish()
