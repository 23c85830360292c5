"""SECDED in the key store: a single-bit injection into a load's first word is corrected on
every FETCH (data right, one corr event with the RAM word address per read); a held arm fires
once; a double-bit injection gives the beat err, the store invalidates the slot and bumps its
generation (the next ACQUIRE answers KEY_EMPTY), the holder keeps its hold until it releases;
every code-word bit position is corrected; an injection never lands on a scrub write."""

import cocotb

from key_tb import (
    CODE_W,
    NUM_CORES,
    NUM_KEYS,
    SLOT_WORDS,
    ST_KEY_EMPTY,
    ST_OK,
    KeyEnv,
    inj_word,
)


async def load_injected(env, slot, dbl, bit_a, bit_b=0, length=64):
    env.inj_kind = 2 if dbl and bit_a != bit_b else 1
    env.load(slot, length=length)
    n = 0
    while env.loads:
        await env.step(inj=inj_word(1, dbl, bit_a, bit_b))
        n += 1
        assert n < 200
    await env.step(inj=0)
    await env.drain(2)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_single_and_double(dut):
    env = KeyEnv(dut, seed=301)
    await env.start()
    s = NUM_KEYS - 1
    p = NUM_CORES - 1
    await load_injected(env, s, 0, 21)
    assert len(env.inj_fired) == 1
    for _ in range(3):
        env.acquire(p, 0, s)
        env.fetch(p, 0, s)
        env.release(p, 0)
    await env.run_until_idle()
    evts = [(c, u, a) for _, c, u, a in env.events]
    assert evts == [(1, 0, s * SLOT_WORDS)] * 3, evts
    # Double-bit error: err beat, slot invalid, generation bumped.
    await load_injected(env, s, 1, 2, 70)
    gen = env.slots[s].gen
    env.acquire(p, 1, s)
    env.fetch(p, 1, s)
    await env.run_until_idle()
    assert not env.slots[s].valid and env.slots[s].gen == gen + 1
    assert [u for _, _, u, _ in env.events][-1] == 1
    assert env.holders.get((p, 1)) == s, "hold ended by the error"
    # A FETCH without the right to the key reads the bad word too: zero beats, no err.
    env.fetch(p, 0, s)
    env.acquire(0, 0, s)
    env.release(p, 1)
    await env.run_until_idle()
    assert [st for _, _, st in env.responses][-2:] == [ST_OK, ST_KEY_EMPTY]
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_arm_fires_once_every_bit(dut):
    env = KeyEnv(dut, seed=302)
    await env.start()
    # Held arm over three loads: one flip.
    env.inj_kind = 1
    for s in range(min(3, NUM_KEYS)):
        env.load(s, length=64)
    while env.loads:
        await env.step(inj=inj_word(1, 0, 5))
    await env.step(inj=0)
    assert len(env.inj_fired) == 1
    for b in range(CODE_W):
        await load_injected(env, 0, 0, b)
        env.acquire(0, 0, 0)
        env.fetch(0, 0, 0)
        env.release(0, 0)
        await env.run_until_idle()
    assert len(env.inj_fired) == 1 + CODE_W
    assert sum(1 for e in env.events if e[1]) == CODE_W
    env.finish()
