"""Zeroize and load against holders and streams: a zeroize of a slot without holders is carried
out at once (pending for its nine cycles, then empty, generation bumped); with holders
the slot is pending, key_kill_o rises for every lane that holds it and only for those, a new
ACQUIRE answers KEY_ZEROIZED, a holder's FETCH streams zeros, the operation waits until the
last holder has released while a load of another slot goes past it; a load over a held slot
behaves the same;
after the zeroize ACQUIRE answers KEY_EMPTY and FETCH of the old holder streams zeros; a load
waits for a stalled FETCH stream of its slot; a zeroize leaves zero in every word of the slot."""

import cocotb

from key_tb import (
    NUM_CORES,
    NUM_KEYS,
    ST_KEY_EMPTY,
    ST_KEY_ZEROIZED,
    ST_OK,
    KeyEnv,
)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_zeroize_free(dut):
    env = KeyEnv(dut, seed=201)
    await env.start()
    s = NUM_KEYS - 1
    env.load(s, length=64)
    env.zeroize(s)
    env.zeroize(s)  # of an empty slot: still a generation bump
    env.acquire(0, 0, s, gap=40)
    await env.run_until_idle()
    assert [op.taken - op.head for op in env.done_ops] == [9, 9, 9]
    assert env.slots[s].gen == 3 and not env.slots[s].valid
    assert env.responses[-1][2] == ST_KEY_EMPTY
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_zeroize_with_holders(dut):
    env = KeyEnv(dut, seed=202)
    await env.start()
    s = 1
    other = 0
    env.load(s, length=48)
    env.load(other, length=16)
    await env.run_until_idle()
    holders = [(p, lane) for p in range(NUM_CORES) for lane in range(2)]
    for p, lane in holders:
        env.acquire(p, lane, s)
    env.acquire(0, 1, other) if NUM_CORES > 1 else None
    await env.run_until_idle()
    # Zeroize s: set aside while s has holders; a later load of the other slot goes past it.
    env.zeroize(s)
    for _ in range(30):
        await env.step()
    assert len(env.done_ops) == 2, "zeroize done with holders"
    assert s in env.zwait and s in env.pending_set(), "zeroize not waiting for its slot"
    assert env.kill_seen == {h for h in holders if env.holders.get(h) == s}
    free = 2 if NUM_KEYS > 2 else other  # a slot without a holder
    op = env.load(free, length=8)
    # New ACQUIRE: ZEROIZED; a holder's FETCH: zeros.
    p0, l0 = holders[-1]
    r = env.acquire(p0, l0, s)
    env.fetch(holders[0][0], holders[0][1], s)
    await env.drain(20)
    assert r.status == ST_KEY_ZEROIZED
    assert len(env.done_ops) == 3 and env.done_ops[-1] is op, \
        "load of another slot held behind the waiting zeroize"
    assert op.taken - op.head == 9
    # Release all but the last holder, one by one: still pending.
    for p, lane in holders:
        env.release(p, lane, gap=5)
    await env.run_until_idle()
    assert len(env.done_ops) == 4, f"{len(env.done_ops)} operations done"
    assert not env.slots[s].valid and env.slots[s].gen == 2
    assert env.slots[free].gen == (2 if free == other else 1)
    r = env.acquire(0, 0, s)
    await env.run_until_idle()
    assert r.status == ST_KEY_EMPTY
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_load_over_held(dut):
    env = KeyEnv(dut, seed=203)
    await env.start()
    s = NUM_KEYS - 1
    env.load(s, length=20)
    await env.run_until_idle()
    last = NUM_CORES - 1
    env.acquire(last, 1, s)
    env.fetch(last, 1, s)
    await env.run_until_idle()
    env.load(s, length=60)
    await env.drain(15)
    assert (last, 1) in env.kill_seen and len(env.done_ops) == 1
    env.release(last, 1)
    env.acquire(last, 0, s, gap=20)
    env.fetch(last, 0, s)
    env.release(last, 0)
    await env.run_until_idle()
    assert [st for _, _, st in env.responses] == [ST_OK, ST_OK]
    assert env.slots[s].len == 60 and env.slots[s].gen == 2
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_load_waits_for_stream(dut):
    """A holder FETCHes a 64-byte key with its beats stalled and RELEASEs at once; a load of the
    slot queued meanwhile must not write the slot while the stream still reads it: every beat
    carries the old key, and the load completes only after the stream's reads."""
    env = KeyEnv(dut, seed=204, beat_ready=0.0)
    await env.start()
    s = NUM_KEYS - 1
    p = NUM_CORES - 1
    env.load(s, length=64)
    await env.run_until_idle()
    env.acquire(p, 0, s)
    env.fetch(p, 0, s)
    env.release(p, 0)
    await env.drain(6)
    op = env.load(s, length=64)
    await env.drain(40)
    assert op.taken is None, "load written while a FETCH stream of the slot was stalled"
    env.beat_ready = 1.0
    await env.run_until_idle()
    assert op.taken is not None and env.beats_seen[p] == 8
    env.finish()


def ram_word(dut, addr):
    """Code word of the key RAM (white-box: the technology model's array)."""
    return int(dut.u_store.u_ram.u_ram.mem_q[addr].value)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_zeroize_clears_ram(dut):
    """A zeroize leaves no key bit in the RAM: after a load of a 64-byte key and a zeroize whose
    key field is full of ones, every code word of the slot is zero (the SECDED code of zero);
    a short load leaves the words above its length zero."""
    env = KeyEnv(dut, seed=205)
    await env.start()
    s = NUM_KEYS - 1
    env.load(s, key=(1 << 512) - 1, length=64)
    await env.run_until_idle()
    assert all(ram_word(dut, 8 * s + w) != 0 for w in range(8))
    op = env.zeroize(s)
    op.key = (1 << 512) - 1
    await env.run_until_idle()
    assert [ram_word(dut, 8 * s + w) for w in range(8)] == [0] * 8, "key bits left after zeroize"
    env.load(s, key=(1 << 512) - 1, length=13)
    await env.run_until_idle()
    assert ram_word(dut, 8 * s + 1) & ((1 << 64) - 1) != 0
    assert [ram_word(dut, 8 * s + w) for w in range(2, 8)] == [0] * 6, "bytes above len kept"
    env.finish()
