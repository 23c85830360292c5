"""Reset under traffic: every slot invalid, nothing pending or held, the RAM initialized again
(no request taken for NUM_KEYS * 8 cycles); the store works after it."""

import cocotb

from key_tb import NUM_CORES, NUM_KEYS, ST_KEY_EMPTY, ST_OK, KeyEnv


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_reset(dut):
    env = KeyEnv(dut, seed=601)
    await env.start()
    for s in range(NUM_KEYS):
        env.load(s, length=64)
    await env.run_until_idle()
    for p in range(NUM_CORES):
        env.acquire(p, 0, p % NUM_KEYS)
        env.fetch(p, 0, p % NUM_KEYS)
    env.zeroize(0)
    for _ in range(6):
        await env.step()
    await env.reset()
    env.acquire(0, 0, 0)
    env.load(0, length=5)
    env.acquire(0, 1, 0, gap=30)
    env.fetch(0, 1, 0)
    env.release(0, 1)
    await env.run_until_idle()
    assert [st for _, _, st in env.responses] == [ST_KEY_EMPTY, ST_OK]
    assert env.slots[0].gen == 1
    env.finish()
