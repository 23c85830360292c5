"""Context store basics: the initialization (no request taken for one cycle per RAM word, then
every word reads zero with no event and every slot invalid); a save then restores from every
port with slot_valid; a READ and a WRITE of one word taken in the same cycle (the READ returns
the written word), a READ one cycle after a WRITE from another port (new word), a READ one
cycle before it (old word); response latency and order per port are checked by the model."""

import cocotb

from ctx_tb import DEPTH, NUM_CONTEXTS, NUM_CORES, OP_READ, OP_WRITE, W_META, CtxEnv, Req


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_init_and_save_restore(dut):
    env = CtxEnv(dut, seed=11)
    await env.start()
    assert DEPTH <= env.init_cycles <= DEPTH + 2, f"initialization took {env.init_cycles} cycles"
    # Every word of the first and the last slot reads zero, no event, slot invalid.
    for slot in {0, NUM_CONTEXTS - 1}:
        env.restore(0, slot, words=range(64))
    await env.run_until_idle()
    assert env.user_evts == 0
    # Save slot 1 (or 0) from the last port, restore it from every port.
    slot = 1 % NUM_CONTEXTS
    env.save(NUM_CORES - 1, slot)
    await env.run_until_idle()
    assert env.valid[slot] == 1
    for p in range(NUM_CORES):
        env.restore(p, slot)
    await env.run_until_idle()
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_same_cycle_order(dut):
    """READs around a WRITE of the same word from another port, at offsets -1, 0 and +1."""
    env = CtxEnv(dut, seed=12)
    await env.start()
    wp = 0
    rp = 1 % NUM_CORES
    for k, off in enumerate([0, 1, -1, 0, 1]):
        slot, widx = k % NUM_CONTEXTS, 5 + k
        data = 0x1111_0000 + k
        await env.drain(4)
        if wp == rp:
            # One port: a READ right behind the WRITE, then right before the next one.
            env.push(wp, Req(OP_WRITE, slot, widx, 0, data))
            env.push(wp, Req(OP_READ, slot, widx))
        else:
            env.push(wp, Req(OP_WRITE, slot, widx, 0, data, gap=max(0, -off)))
            env.push(rp, Req(OP_READ, slot, widx, gap=max(0, off)))
        await env.run_until_idle()
    # Set_valid META write and a READ of META in the same cycle: the READ sees the slot valid.
    slot = 2 % NUM_CONTEXTS
    env.push(wp, Req(OP_WRITE, slot, W_META, 1, 0xABCD))
    env.push(rp, Req(OP_READ, slot, W_META))
    await env.run_until_idle()
    if NUM_CORES > 1:
        assert env.bypass_reads == 3, f"{env.bypass_reads} same-cycle READs"
    env.finish()
