"""Loads and zeroizes that wait for the holders of their slot do not hold those of other slots,
and each slot keeps its order: a load of a held slot is parked, a zeroize of a held slot waits
on its slot's bit, operations on free slots behind them are written at once (nine cycles from
the head); a second operation on a waiting slot stays at the head until the first is written,
and the slot ends with the later key. Key hygiene: the parked-load register and every entry of
the beat FIFOs are zero once their key has been used (white-box reads of those registers)."""

import cocotb

from key_tb import NUM_CORES, NUM_KEYS, ST_OK, KeyEnv


def park_bits(dut):
    return int(dut.u_store.u_load.park_key_q.value)


def beat_fifo_bits(dut):
    total = 0
    for p in range(NUM_CORES):
        fifo = getattr(dut.u_store.u_fetch, "gen_stream")[p].u_beat_fifo
        total |= int(fifo.mem_q.value)
    return total


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_waiting_ops_do_not_block(dut):
    env = KeyEnv(dut, seed=231)
    await env.start()
    a, b = 0, NUM_KEYS - 1
    env.load(a, length=64)
    env.load(b, length=64)
    await env.run_until_idle()
    env.acquire(0, 0, a)
    await env.run_until_idle()
    # A load of the held slot a is parked; a zeroize and a load of b go past it.
    wait_load = env.load(a, length=40)
    z = env.zeroize(b)
    ld = env.load(b, length=24)
    for _ in range(60):
        await env.step()
    assert wait_load.taken is None and env.park is wait_load, "load of a held slot not parked"
    assert z.taken is not None and ld.taken is not None, "operations of a free slot held back"
    assert z.taken - z.head == 9 and ld.taken - ld.head == 9
    assert env.slots[b].valid and env.slots[b].len == 24
    # A second load of the waiting slot a stays at the head behind the parked one.
    second = env.load(a, length=8)
    for _ in range(20):
        await env.step()
    assert second.left is None and second.head is None, "second load of a waiting slot decoded"
    env.release(0, 0)
    await env.run_until_idle()
    assert wait_load.taken < second.taken, "order of one slot's operations not kept"
    assert env.slots[a].len == 8 and env.slots[a].gen == 3
    assert park_bits(dut) == 0, "key bits left in the parked-load register"
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_waiting_zeroizes(dut):
    """Zeroizes of two held slots both wait on their bits; a load of a third slot behind them
    is written at once; each zeroize is written once its last holder has released."""
    env = KeyEnv(dut, seed=232)
    await env.start()
    slots = [0, 1, 2] if NUM_KEYS > 2 else [0, 1]
    for s in slots:
        env.load(s, length=32)
    await env.run_until_idle()
    held = slots[:2] if NUM_KEYS > 2 else slots[:1]
    for i, s in enumerate(held):
        env.acquire(0, i, s)
    await env.run_until_idle()
    zs = [env.zeroize(s) for s in held]
    ld = env.load(slots[-1], length=16)
    for _ in range(60):
        await env.step()
    assert all(z.taken is None for z in zs) and sorted(env.zwait) == held
    assert ld.taken is not None and ld.taken - ld.head == 9
    for i in reversed(range(len(held))):
        env.release(0, i, gap=10)
    await env.run_until_idle()
    assert all(z.taken is not None for z in zs)
    assert all(not env.slots[s].valid for s in held)
    env.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_beat_fifo_cleared(dut):
    """Every FETCH beat leaves a zero entry behind: with stalled beats the FIFO holds key bytes,
    once every beat has been taken it holds none."""
    env = KeyEnv(dut, seed=233, beat_ready=0.0)
    await env.start()
    s = NUM_KEYS - 1
    key = (1 << 512) - 1
    env.load(s, key=key, length=64)
    await env.run_until_idle()
    for p in range(NUM_CORES):
        env.acquire(p, 1, s)
        env.fetch(p, 1, s)
    await env.drain(30)
    assert beat_fifo_bits(dut) != 0, "stalled beats not in the beat FIFO"
    env.beat_ready = 1.0
    for p in range(NUM_CORES):
        env.release(p, 1)
    await env.run_until_idle()
    assert [st for _, _, st in env.responses] == [ST_OK] * NUM_CORES
    assert beat_fifo_bits(dut) == 0, "key bytes left in a beat FIFO after use"
    env.finish()
