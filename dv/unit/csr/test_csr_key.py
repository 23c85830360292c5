"""hce_csr key load: KEY_DATA and KEY_CTRL are write-only (read zero); a KEY_CTRL write with
commit offers slot, length, policy and the 16 key words on key_load_o (zeroize 0) and holds them
while key_load_ready_i is low; a key write meanwhile is held back (no B) while the read path
still answers; after the transfer the key words are cleared; KEY_CTRL without commit loads
nothing."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from csr_tb import OKAY, SLVERR, P, CsrTb


def key_load(dut):
    v = int(dut.key_load_o.value)
    return {"zeroize": v >> 535 & 1, "slot": v >> 527 & 0xFF, "len": v >> 520 & 0x7F,
            "policy": v >> 512 & 0xFF, "key": v & ((1 << 512) - 1)}


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_key(dut):
    rng = random.Random(0xC5_0006)
    tb = CsrTb(dut)
    await tb.start()
    for rnd in range(3):
        words = [rng.getrandbits(32) for _ in range(16)]
        for w, value in enumerate(words):
            assert await tb.wr(0x500 + 4 * w, value) == OKAY
            got, resp = await tb.rd(0x500 + 4 * w)
            assert (got, resp) == (0, OKAY), "key data readable"
        slot = rng.randrange(P["NUM_KEYS"])
        length, policy = rng.randrange(1, 65), rng.getrandbits(8)
        assert await tb.wr(0x540, slot | length << 8 | policy << 16) == OKAY  # no commit
        await ClockCycles(dut.clk_i, 3)
        assert int(dut.key_load_valid_o.value) == 0, "key offered without commit"
        assert await tb.wr(0x540, slot | length << 8 | policy << 16 | 1 << 31) == OKAY
        got, _ = await tb.rd(0x540)
        assert got == 0, "KEY_CTRL readable"
        await ReadOnly()
        assert int(dut.key_load_valid_o.value) == 1, "no key offered after commit"
        want = sum(v << (32 * i) for i, v in enumerate(words))
        assert key_load(dut) == {"zeroize": 0, "slot": slot, "len": length, "policy": policy,
                                 "key": want}, "key_load_o payload"
        # a key write while the load is offered waits; reads go on
        extra = rng.getrandbits(32)
        task = cocotb.start_soon(tb.wr(0x500, extra))
        await ClockCycles(dut.clk_i, 20)
        assert not task.done(), "key write completed while the load was offered"
        got, resp = await tb.rd(0x000)
        assert resp == OKAY and got == 0x4843_4531, "read path blocked by the key write"
        assert key_load(dut)["key"] == want, "payload changed while offered"
        await FallingEdge(dut.clk_i)
        dut.key_load_ready_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.key_load_ready_i.value = 0
        assert await task == OKAY
        await ClockCycles(dut.clk_i, 2)
        assert int(dut.key_load_valid_o.value) == 0, "key still offered after the transfer"
        # the words were cleared at the transfer; the held write landed after it
        assert await tb.wr(0x540, 1 << 31) == OKAY
        await ReadOnly()
        assert key_load(dut)["key"] == extra, "key words not cleared after the transfer"
        await FallingEdge(dut.clk_i)
        dut.key_load_ready_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.key_load_ready_i.value = 0


def staged(dut):
    return int(dut.key_load_valid_o.value)


async def take(dut):
    await FallingEdge(dut.clk_i)
    dut.key_load_ready_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.key_load_ready_i.value = 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_csr_key_zeroize(dut):
    """KEY_ZEROIZE goes through the staging register of KEY_CTRL: a write with go offers
    zeroize 1 with the slot and no key bits (the collected KEY_DATA words stay for a later
    commit); without go nothing is offered; while an operation is offered KEY_ZEROIZE waits like
    KEY_DATA and KEY_CTRL; a commit or go naming a slot at or above NUM_KEYS answers SLVERR and
    stages nothing; KEY_ZEROIZE is local (never on csr_req) and reads zero."""
    nkeys = P["NUM_KEYS"]
    rng = random.Random(0xC5_0007)
    tb = CsrTb(dut)
    await tb.start()
    words = [rng.getrandbits(32) for _ in range(16)]
    for w, value in enumerate(words):
        assert await tb.wr(0x500 + 4 * w, value) == OKAY
    # Without go: nothing.
    assert await tb.wr(0x544, nkeys - 1) == OKAY
    await ClockCycles(dut.clk_i, 3)
    assert staged(dut) == 0, "zeroize staged without go"
    # Out-of-range slots: SLVERR, nothing staged.
    for slot in (nkeys, 0xFF):
        assert await tb.wr(0x544, slot | 1 << 31) == SLVERR, "zeroize of a missing slot"
        assert await tb.wr(0x540, slot | 32 << 8 | 1 << 31) == SLVERR, "commit of a missing slot"
        await ClockCycles(dut.clk_i, 2)
        assert staged(dut) == 0, "operation staged for a missing slot"
    got, resp = await tb.rd(0x544)
    assert (got, resp) == (0, OKAY), "KEY_ZEROIZE read"
    # Zeroize with go.
    slot = rng.randrange(nkeys)
    assert await tb.wr(0x544, slot | 1 << 31) == OKAY
    await ReadOnly()
    assert staged(dut) == 1
    assert key_load(dut) == {"zeroize": 1, "slot": slot, "len": 0, "policy": 0, "key": 0}
    # A second zeroize and a commit wait behind it.
    t1 = cocotb.start_soon(tb.wr(0x544, (slot ^ 1) % nkeys | 1 << 31))
    await ClockCycles(dut.clk_i, 15)
    assert not t1.done(), "zeroize completed while an operation was offered"
    await take(dut)
    assert await t1 == OKAY
    await ReadOnly()
    assert key_load(dut)["zeroize"] == 1 and key_load(dut)["slot"] == (slot ^ 1) % nkeys
    await take(dut)
    # The key words survived both zeroizes.
    assert await tb.wr(0x540, slot | 64 << 8 | 0x24 << 16 | 1 << 31) == OKAY
    await ReadOnly()
    want = sum(v << (32 * i) for i, v in enumerate(words))
    assert key_load(dut) == {"zeroize": 0, "slot": slot, "len": 64, "policy": 0x24, "key": want}
    await take(dut)
    await ClockCycles(dut.clk_i, 2)
    assert staged(dut) == 0
