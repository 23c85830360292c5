"""Invalidations: INVAL from every port in one cycle together with a register invalidation and
an uncorrectable READ (all reported, one per cycle, none lost); a flood that leaves every slot
pending at once (each reported within NUM_CONTEXTS + 1 cycles); repeated invalidations of one
slot (merged while pending, a report after the last); a set_valid WRITE and an INVAL of one
slot in one cycle (the clear wins); register invalidations of slots that do not exist (slot
index NUM_CONTEXTS to 63: no report, no change); slot_valid_o follows every change."""

import cocotb

from ctx_tb import (
    NUM_CONTEXTS,
    NUM_CORES,
    OP_INVAL,
    OP_READ,
    OP_WRITE,
    W_META,
    CtxEnv,
    Req,
)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_inval_burst(dut):
    env = CtxEnv(dut, seed=61)
    await env.start()
    slots = list(range(NUM_CONTEXTS))
    for s in slots:
        env.push(s % NUM_CORES, Req(OP_WRITE, s, W_META, 1, s))
    await env.run_until_idle()
    assert all(env.valid)
    # Uncorrectable word in the last slot, read so that its clear meets the INVALs.
    last = NUM_CONTEXTS - 1
    env.inject_next_write(1, 0, 1)
    env.push(0, Req(OP_WRITE, last, 4, 0, 1))
    await env.run_until_idle()
    env.push(0, Req(OP_READ, last, 4))
    await env.step()
    await env.step()
    for p in range(NUM_CORES):
        env.push(p, Req(OP_INVAL, p % NUM_CONTEXTS))
    await env.step(csr_slot=(NUM_CORES + 1) % NUM_CONTEXTS)
    await env.run_until_idle()
    exp = {p % NUM_CONTEXTS for p in range(NUM_CORES)} | {(NUM_CORES + 1) % NUM_CONTEXTS, last}
    got = {s for _, s in env.inval_pulses}
    assert got == exp, f"reports {sorted(got)}, expected {sorted(exp)}"
    # Every slot invalidated at once by register writes on consecutive cycles.
    env.inval_pulses.clear()
    for s in slots:
        await env.step(csr_slot=s)
    await env.drain()
    assert sorted(s for _, s in env.inval_pulses) == slots
    # Flood: every port and the register invalidate a different slot in every cycle, so that
    # all slots are pending at once; each is reported within the bound.
    env.inval_pulses.clear()
    k = 0
    for cyc in range(NUM_CONTEXTS // (NUM_CORES + 1) + 2):
        for p in range(NUM_CORES):
            env.push(p, Req(OP_INVAL, k % NUM_CONTEXTS))
            k += 1
        await env.step(csr_slot=k % NUM_CONTEXTS)
        k += 1
    await env.run_until_idle()
    assert {s for _, s in env.inval_pulses} == set(slots)
    # Repeated invalidations of one slot, and slots that do not exist.
    env.inval_pulses.clear()
    for k in range(6):
        await env.step(csr_slot=0)
    for bad in range(NUM_CONTEXTS, 64):
        await env.step(csr_slot=bad)
    await env.drain()
    assert 1 <= len(env.inval_pulses) <= 6 and all(s == 0 for _, s in env.inval_pulses)
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_set_and_clear(dut):
    env = CtxEnv(dut, seed=62)
    await env.start()
    slot = 1 % NUM_CONTEXTS
    if NUM_CORES > 1:
        # WRITE with set_valid on port 0 and INVAL on port 1 in one cycle: invalid.
        env.push(0, Req(OP_WRITE, slot, W_META, 1, 9))
        env.push(1, Req(OP_INVAL, slot))
        await env.run_until_idle()
        assert env.valid[slot] == 0
    # The register invalidation in the RAM cycle of a set_valid WRITE: invalid.
    env.push(0, Req(OP_WRITE, slot, W_META, 1, 9))
    await env.step()
    await env.step(csr_slot=slot)
    await env.run_until_idle()
    assert env.valid[slot] == 0
    # Set again, then INVAL from the same port right behind it: invalid, one report each.
    env.inval_pulses.clear()
    env.push(0, Req(OP_WRITE, slot, W_META, 1, 9))
    env.push(0, Req(OP_INVAL, slot))
    env.push(0, Req(OP_WRITE, slot, W_META, 1, 10))
    await env.run_until_idle()
    assert env.valid[slot] == 1 and len(env.inval_pulses) == 1
    env.finish()
