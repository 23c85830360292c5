"""Key store basics: every slot loads and answers ACQUIRE with its length and generation; the
policy table (HMAC SHA-224/256 needs hmac_sha256, the SHA-384/512 family hmac_sha512, KMAC128
kmac128, KMAC256 kmac256, HASH, CHAIN, TREE and mismatched algorithms never); an empty slot
answers KEY_EMPTY; FETCH streams ceil(len / 8) beats with the bytes at and above len zero, a
zero-length key none, a length above 64 is taken as 64; a FETCH by a lane that does not hold
the slot streams zeros; RELEASE ends the hold; every load bumps the generation; a load of a
slot at or above NUM_KEYS is taken and dropped; ACQUIRE of such a slot answers KEY_EMPTY."""

import cocotb

from key_tb import (
    ALG_CSHAKE128,
    ALG_CSHAKE256,
    ALG_SHA224,
    ALG_SHA256,
    ALG_SHA384,
    ALG_SHA3_256,
    ALG_SHA512,
    ALG_SHA512_224,
    ALG_SHA512_256,
    ALG_SHAKE128,
    NUM_CORES,
    NUM_KEYS,
    OP_CHAIN,
    OP_HASH,
    OP_HMAC,
    OP_KMAC,
    OP_TREE,
    POL_ALL,
    POL_HMAC256,
    POL_HMAC512,
    POL_KMAC128,
    POL_KMAC256,
    POL_SIDEBAND,
    ST_KEY_EMPTY,
    ST_KEY_POLICY,
    ST_OK,
    KeyEnv,
)

CASES = [(OP_HMAC, a) for a in (ALG_SHA224, ALG_SHA256, ALG_SHA384, ALG_SHA512, ALG_SHA512_224,
                                 ALG_SHA512_256, ALG_SHA3_256)]
CASES += [(OP_KMAC, a) for a in (ALG_CSHAKE128, ALG_CSHAKE256, ALG_SHAKE128, ALG_SHA256)]
CASES += [(OP_HASH, ALG_SHA256), (OP_CHAIN, ALG_SHA256), (OP_TREE, ALG_CSHAKE128)]


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_load_acquire_fetch(dut):
    env = KeyEnv(dut, seed=101)
    await env.start()
    lens = [0, 1, 7, 8, 9, 31, 32, 33, 63, 64]
    for s in range(NUM_KEYS):
        env.load(s, length=lens[s % len(lens)], policy=POL_ALL)
    # Before the loads: every slot is empty.
    env.acquire(0, 0, NUM_KEYS - 1)
    await env.run_until_idle()
    for s in range(NUM_KEYS):
        p, lane = s % NUM_CORES, s % 2
        env.acquire(p, lane, s)
        env.fetch(p, lane, s)
        env.fetch(p, lane, s)
        env.release(p, lane)
    await env.run_until_idle()
    assert all(st == ST_OK for _, _, st in env.responses[1:]), env.responses
    assert env.responses[0][2] == ST_KEY_EMPTY
    # Generations: one load each.
    assert all(s.gen == 1 for s in env.slots)
    # Reload slot 0 twice: generation 3.
    env.load(0, length=64)
    env.load(0, length=70)  # taken as 64
    env.acquire(0, 1, 0)
    env.fetch(0, 1, 0)
    env.release(0, 1)
    await env.run_until_idle()
    assert env.slots[0].gen == 3 and env.slots[0].len == 64
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_policy_table(dut):
    env = KeyEnv(dut, seed=102)
    await env.start()
    pols = [POL_HMAC256, POL_HMAC512, POL_KMAC128, POL_KMAC256, POL_SIDEBAND, POL_ALL, 0, 0xC2]
    slot = NUM_KEYS - 1
    for pol in pols:
        env.load(slot, length=32, policy=pol)
        await env.run_until_idle()
        for i, (jop, alg) in enumerate(CASES):
            r = env.acquire(i % NUM_CORES, i % 2, slot, jop, alg)
            env.release(i % NUM_CORES, i % 2)
            await env.run_until_idle()
            assert r.status in (ST_OK, ST_KEY_POLICY)
    n_ok = sum(1 for _, _, st in env.responses if st == ST_OK)
    assert n_ok == 2 + 4 + 1 + 1 + 0 + 8 + 0 + 0, f"{n_ok} grants"
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_blind_fetch_and_range(dut):
    env = KeyEnv(dut, seed=103)
    await env.start()
    env.load(1, length=40)
    env.load(NUM_KEYS, length=40)  # dropped
    env.load(0xFF, length=40)  # dropped
    await env.run_until_idle()
    assert [op.taken - op.head for op in env.done_ops] == [9], "load of a free slot"
    last = NUM_CORES - 1
    env.fetch(last, 0, 1)  # no hold: zeros
    env.acquire(last, 0, 1)
    env.fetch(last, 1, 1)  # the other lane holds nothing: zeros
    env.fetch(last, 0, 1)  # holder: the key
    env.acquire(last, 1, NUM_KEYS)  # no such slot
    env.acquire(last, 1, 0xFF)
    env.release(last, 0)
    env.fetch(last, 0, 1)  # released: zeros
    await env.run_until_idle()
    assert [st for _, _, st in env.responses] == [ST_OK, ST_KEY_EMPTY, ST_KEY_EMPTY]
    assert env.beats_seen[last] == 4 * 5
    assert not any(env.slots[s].valid for s in range(NUM_KEYS) if s != 1)
    env.finish()
