"""Requests from the first cycle after reset while the RAM is zeroed beside them: every port
restores a slot and saves another from the first cycle (the last slot first, the one the sweep
reaches last), READs of slots not yet swept read zero with slot_valid 0 and no ECC event, each
save's first WRITE waits at most for the slot being swept and the slots the other ports wait
for, the saved words read back, and the
sweep still ends (init_done_o) with every other slot reading zero. The RAM and the flops start
from random values."""

import cocotb

from ctx_tb import NUM_CONTEXTS, NUM_CORES, SLOT_WORDS, CtxEnv


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_requests_after_reset(dut):
    env = CtxEnv(dut, seed=81)
    await env.start(wait_init=False)
    saved = {}
    for p in range(NUM_CORES):
        slot = (NUM_CONTEXTS - 1 - p) % NUM_CONTEXTS
        env.restore(p, (slot + NUM_CONTEXTS // 2) % NUM_CONTEXTS, words=range(8))
        saved[p] = (slot, env.save(p, slot, gap_max=1))
    start = env.cycle
    await env.run_until_idle()
    assert not env.init_done, "sweep ended before the saves (test too slow)"
    assert env.user_evts == 0
    first_save = env.cycle - start
    cocotb.log.info(f"INFO: saves of {NUM_CORES} ports from the first cycle after reset done in "
                    f"{first_save} eclk; longest WRITE wait {env.max_write_wait_init} eclk "
                    f"(sweep of {NUM_CONTEXTS * SLOT_WORDS} words)")
    assert env.max_write_wait_init < 2 * (NUM_CORES + 1) * SLOT_WORDS
    for p in range(NUM_CORES):
        env.restore(p, saved[p][0])
    await env.run_until_idle()
    # Run until the sweep has ended: every slot reads zero and invalid except the saved ones.
    n = 0
    while not env.init_done:
        await env.step()
        n += 1
        assert n <= NUM_CONTEXTS * SLOT_WORDS + 64, "sweep does not end"
    for p in range(NUM_CORES):
        env.restore(p, (saved[p][0] + 1) % NUM_CONTEXTS, words=range(0, SLOT_WORDS, 7))
    await env.run_until_idle()
    assert env.user_evts == 0
    env.finish()
