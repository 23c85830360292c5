"""FETCH throughput: one cluster streams a 64-byte key's 8 beats in 8 consecutive cycles
after the first (4 cycles from the FETCH); every cluster fetching at once shares the RAM port
at one word per cycle in all (8 * NUM_CORES beats within 8 * NUM_CORES + 6 cycles)."""

import cocotb

from key_tb import NUM_CORES, NUM_KEYS, KeyEnv


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_fetch_rate(dut):
    env = KeyEnv(dut, seed=701)
    await env.start()
    for s in range(NUM_KEYS):
        env.load(s, length=64)
    for p in range(NUM_CORES):
        env.acquire(p, 0, p % NUM_KEYS)
    await env.run_until_idle()
    env.fetch(0, 0, 0)
    start = env.cycle
    n = 0
    first = None
    while env.beats_seen[0] < 8:
        await env.step()
        if env.beats_seen[0] and first is None:
            first = env.cycle - 1
        n += 1
        assert n < 40
    last = env.cycle - 1
    assert first - start == 4, f"first beat {first - start} cycles after the FETCH"
    assert last - first == 7, f"8 beats in {last - first + 1} cycles"
    base = list(env.beats_seen)
    for p in range(NUM_CORES):
        env.fetch(p, 0, p % NUM_KEYS)
    start = env.cycle
    while sum(env.beats_seen) - sum(base) < 8 * NUM_CORES:
        await env.step()
        assert env.cycle - start < 8 * NUM_CORES + 20
    took = env.cycle - start
    dut._log.info("%d clusters: %d beats in %d cycles", NUM_CORES, 8 * NUM_CORES, took)
    assert took <= 8 * NUM_CORES + 6, f"{took} cycles"
    env.finish()
