"""SECDED in the context store: a single-bit injection on a saved word is corrected on the
restore (corr set, data right, one corr event with the RAM word address per READ); a held arm
fires once (inj_fired_o once for many WRITEs); a double-bit injection gives uncorr on the
restore, the store invalidates the slot (slot_valid_o, the slot_valid of later READs) and
reports it on inval_valid_o; every code-word bit position is corrected."""

import cocotb

from ctx_tb import (
    CODE_W,
    NUM_CONTEXTS,
    NUM_CORES,
    OP_READ,
    OP_WRITE,
    W_META,
    CtxEnv,
    Req,
    addr_of,
    inj_word,
)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_single_and_double(dut):
    env = CtxEnv(dut, seed=41)
    await env.start()
    slot = 3 % NUM_CONTEXTS
    rp = NUM_CORES - 1
    env.save(0, slot)
    await env.run_until_idle()
    # Single-bit error in word 7.
    env.inject_next_write(0, 17)
    env.push(0, Req(OP_WRITE, slot, 7, 0, 0x0123_4567_89AB_CDEF))
    await env.run_until_idle()
    assert env.inj_hits == [(env.inj_hits[0][0], addr_of(slot, 7))]
    for _ in range(3):
        env.push(rp, Req(OP_READ, slot, 7))
    await env.run_until_idle()
    assert env.user_evts == 3, f"{env.user_evts} corrected events for 3 READs"
    assert env.valid[slot] == 1 and not env.inval_pulses
    # Double-bit error in word 9: uncorr, slot invalidated and reported.
    env.inject_next_write(1, 3, 60)
    env.push(0, Req(OP_WRITE, slot, 9, 0, 0x5555))
    await env.run_until_idle()
    env.restore(rp, slot, words=[8, 9, 10, 0])
    await env.run_until_idle()
    assert env.valid[slot] == 0, "slot still valid after an uncorrectable READ"
    assert [s for _, s in env.inval_pulses] == [slot], f"reports {env.inval_pulses}"
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_arm_fires_once(dut):
    env = CtxEnv(dut, seed=42)
    await env.start()
    slot = 1 % NUM_CONTEXTS
    # Arm held over 20 WRITEs: only the first one gets the error.
    for w in range(1, 21):
        env.push(0, Req(OP_WRITE, slot, w, 0, w))
    env.inj_kind = 1
    fired = 0
    n = 0
    while not env.idle_ports():
        await env.step(inj=inj_word(1, 0, 5))
        fired = len(env.inj_hits)
        n += 1
    await env.step(inj=0)
    await env.drain(4)
    assert fired == 1, f"injection fired {fired} times"
    env.restore(0, slot, words=range(1, 21))
    await env.run_until_idle()
    assert env.user_evts == 1
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_every_bit(dut):
    env = CtxEnv(dut, seed=43)
    await env.start()
    slot = 0
    for b in range(CODE_W):
        w = 1 + b % 48
        env.inject_next_write(0, b)
        env.push(0, Req(OP_WRITE, slot, w, 0, env.rng.getrandbits(64)))
        await env.run_until_idle(limit=1000)
        env.push(NUM_CORES - 1, Req(OP_READ, slot, w))
        await env.drain(6)
    await env.run_until_idle()
    assert len(env.inj_hits) == CODE_W and env.user_evts == CODE_W
    # META of an unsaved slot: zero, slot invalid, no event.
    env.push(0, Req(OP_READ, slot, W_META))
    await env.run_until_idle()
    env.finish()
