"""Key shares of a masked build (MASKED=1; key page, "Key shares"). Every beat is checked by the
model: a masked FETCH's two shares XOR to the key, an unmasked FETCH carries the key and a zero
share 1, bytes at and above nbytes are zero in both.
  split      CSR-style loads (share 1 zero on the port) and sideband-style loads (random
             shares): the stored share 1 is neither zero nor the port's share 1 (the store split
             or refreshed it with PRNG bits), white-box on both RAMs' words; masked and unmasked
             FETCHes from every cluster
  zeroize    a zeroize leaves every word of both shares zero (white-box)
  inject     SHARE1 injection: a single-bit flip in share 1 is corrected on every FETCH (evt1_o
             at NUM_KEYS x 8 + word, no event of share 0); a double-bit flip gives err, the slot
             invalid; a flip of share 0 reports on evt_o only
  scrub      share 1's scrub controller repairs a single-bit word and holds a double-bit one
Runs only in a MASKED_KECCAK build."""

import cocotb

from key_tb import (
    DEPTH,
    MASKED,
    NUM_CORES,
    NUM_KEYS,
    SLOT_WORDS,
    ST_KEY_EMPTY,
    ST_OK,
    KeyEnv,
    inj_word,
    key_words,
    scrub_word,
)
from test_key_ecc import load_injected


def need_masked():
    assert MASKED, "build without MASKED_KECCAK: run make MASKED=1"


def ram_word(dut, share, addr):
    """Data bits (64) of RAM word addr of a share, from the tech RAM's array (white-box)."""
    ram = dut.u_store.u_ram if share == 0 else dut.u_store.gen_share1.u_ram1
    return int(ram.u_ram.mem_q[addr].value) & (2**64 - 1)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_shares_split(dut):
    need_masked()
    env = KeyEnv(dut, seed=601)
    await env.start()
    ops = {}
    for s in range(NUM_KEYS):
        ln = (64, 33, 8, 1, 57, 64)[s % 6]
        ops[s] = env.load(s, length=ln, key1=0 if s % 2 == 0 else None)
    await env.run_until_idle()
    for s, op in ops.items():
        kw = key_words(op.key ^ op.key1, op.len)
        k1 = key_words(op.key1, op.len)
        for w in range((op.len + 7) // 8):
            a = s * SLOT_WORDS + w
            w0, w1 = ram_word(dut, 0, a), ram_word(dut, 1, a)
            assert w0 ^ w1 == kw[w], f"slot {s} word {w}: shares do not XOR to the key"
            if op.len >= 8 * (w + 1):
                assert w1 != 0, f"slot {s} word {w}: share 1 zero (not split)"
                assert w1 != k1[w], f"slot {s} word {w}: share 1 is the port's (not refreshed)"
                assert w0 != kw[w], f"slot {s} word {w}: share 0 is the key"
        for w in range((op.len + 7) // 8, SLOT_WORDS):
            a = s * SLOT_WORDS + w
            assert ram_word(dut, 0, a) == 0 and ram_word(dut, 1, a) == 0, \
                f"slot {s} word {w} above len not zero"
    # Masked and unmasked FETCHes from every cluster and lane.
    for i in range(4 * NUM_CORES):
        p, lane, s = i % NUM_CORES, (i // NUM_CORES) % 2, i % NUM_KEYS
        masked = (i // 2) % 2
        env.acquire(p, lane, s, masked=masked)
        env.fetch(p, lane, s, masked=masked)
        env.release(p, lane)
    await env.run_until_idle()
    n_masked = sum(1 for x in env.share1_beats if x)
    assert n_masked >= NUM_CORES, f"{n_masked} nonzero share-1 beats of masked FETCHes"
    assert not env.events and not env.events1
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_shares_zeroize(dut):
    need_masked()
    env = KeyEnv(dut, seed=602)
    await env.start()
    for s in range(NUM_KEYS):
        env.load(s, length=64)
    await env.run_until_idle()
    for s in range(0, NUM_KEYS, 2):
        env.zeroize(s)
    p = NUM_CORES - 1
    env.acquire(p, 0, NUM_KEYS - 1, masked=1)
    env.fetch(p, 0, NUM_KEYS - 1, masked=1)
    env.release(p, 0)
    await env.run_until_idle()
    for s in range(NUM_KEYS):
        for w in range(SLOT_WORDS):
            a = s * SLOT_WORDS + w
            w0, w1 = ram_word(dut, 0, a), ram_word(dut, 1, a)
            if s % 2 == 0:
                assert w0 == 0 and w1 == 0, f"slot {s} word {w} not cleared in both shares"
            else:
                assert w1 != 0, f"slot {s} word {w}: share 1 lost"
    env.acquire(0, 0, 0, masked=1)
    await env.run_until_idle()
    assert env.responses[-1][2] == ST_KEY_EMPTY
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_shares_inject(dut):
    need_masked()
    env = KeyEnv(dut, seed=603)
    await env.start()
    s = NUM_KEYS - 1
    p = NUM_CORES - 1
    env.inj_share1 = 1
    await load_injected(env, s, 0, 13)
    assert len(env.inj_fired) == 1
    for masked in (1, 0, 1):
        env.acquire(p, 0, s, masked=masked)
        env.fetch(p, 0, s, masked=masked)
        env.release(p, 0)
    await env.run_until_idle()
    evts = [(c, u, a) for _, c, u, a in env.events1]
    assert evts == [(1, 0, s * SLOT_WORDS)] * 3, evts
    assert not env.events, env.events
    # The address on the port is share 1's: NUM_KEYS x 8 + word (checked by the model).
    # Double-bit flip of share 1: err beat, slot invalid, generation bumped.
    await load_injected(env, s, 1, 2, 70)
    gen = env.slots[s].gen
    env.acquire(p, 1, s, masked=1)
    env.fetch(p, 1, s, masked=1)
    env.release(p, 1)
    await env.run_until_idle()
    assert not env.slots[s].valid and env.slots[s].gen == gen + 1
    assert env.events1[-1][2] == 1 and not env.events
    # Share 0 again: evt_o only.
    env.inj_share1 = 0
    await load_injected(env, 0, 0, 40)
    env.acquire(0, 0, 0, masked=1)
    env.fetch(0, 0, 0, masked=1)
    env.release(0, 0)
    await env.run_until_idle()
    assert [a for _, _, _, a in env.events] == [0], env.events
    assert [st for _, _, st in env.responses][-1] == ST_OK
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_shares_scrub(dut):
    need_masked()
    env = KeyEnv(dut, seed=604)
    await env.start()
    s1, s2 = 0, NUM_KEYS - 1
    env.inj_share1 = 1
    await load_injected(env, s1, 0, 9)
    await load_injected(env, s2, 1, 4, 40)
    await env.step(scrub=scrub_word(1, 1))
    await env.drain(3 * DEPTH)
    a1, a2 = s1 * SLOT_WORDS, s2 * SLOT_WORDS
    corr = [e for e in env.events1 if e[1]]
    assert [e[3] for e in corr] == [a1], f"share-1 corrected events {corr}"
    assert not [e for e in env.events if e[1] or e[2]], env.events
    assert env.scrub_reports1 == [] and env.scrub_rule1.held == a2, env.scrub_rule1.held
    # The repaired word reads clean.
    env.ram_err1[a1] = 0
    env.acquire(0, 0, s1, masked=1)
    env.fetch(0, 0, s1, masked=1)
    env.release(0, 0)
    await env.run_until_idle()
    assert len([e for e in env.events1 if e[3] == a1]) == 1
    await env.step(scrub=scrub_word(0, 1))
    env.finish()
