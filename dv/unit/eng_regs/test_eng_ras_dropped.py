"""RAS_DROPPED from every source of the engine RAS event collector: with the collector's output
held, two events fill its skid buffer (context-store source), then each source present in the
build (state bank per core, context store, context-store scrub, parity retry, key store, key
store scrub, node stack, node-stack scrub and midstate per core) gets SRC_DEPTH + 2 events on
consecutive cycles: exactly two are lost on that source's drop_o, RAS_DROPPED counts them and
shows the source's sticky bit (bits 30:24 for sources 0..6, bit 31 for the key store, the
node stacks and the midstate stores), and a write clears the register. Then the output is released: every kept word
comes out, per source in order, with its RAM id, core, flags and address, and nothing more is
lost."""

import cocotb

from eng_tb import (EREG_RAS_DROPPED, NUM_SRC, SKID, SRC_CTX, SRC_DEPTH, EngEnv,
                    present_sources)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_ras_dropped_every_source(dut):
    env = EngEnv(dut, seed=11)
    await env.start()
    dut.out_ready_i.value = 0
    # Two words into the skid buffer: they leave the context-store FIFO.
    await env.pulses(SRC_CTX, SKID)
    await env.cycles(6)
    env.fifo[SRC_CTX] = 0
    env.skid = SKID
    assert await env.read(EREG_RAS_DROPPED) == 0, "RAS_DROPPED not 0 after reset"
    for src in present_sources():
        before = list(env.drops_seen)
        await env.pulses(src, SRC_DEPTH + 2)
        await env.cycles(3)
        got = await env.read(EREG_RAS_DROPPED)
        want = env.ras_dropped_model()
        assert got == want, f"source {src}: RAS_DROPPED 0x{got:08x}, model 0x{want:08x}"
        delta = [a - b for a, b in zip(env.drops_seen, before)]
        assert delta[src] == 2 and sum(delta) == 2, f"source {src}: drop pulses {delta}"
        await env.write(EREG_RAS_DROPPED, 0)
        env.dropped, env.sticky = 0, 0
        got = await env.read(EREG_RAS_DROPPED)
        assert got == 0, f"source {src}: RAS_DROPPED 0x{got:08x} after the clearing write"
        cocotb.log.info(f"source {src}: 2 events lost and counted, sticky bit 0x{want >> 24:02x}")
    # Drain: every kept word, per source in order.
    dut.out_ready_i.value = 1
    await env.cycles(4 * NUM_SRC * SRC_DEPTH + 20)
    kept = sum(len(v) for v in env.expect.values())
    assert len(env.out_words) == kept, f"{len(env.out_words)} words out, {kept} kept"
    for src in range(NUM_SRC):
        mine = [w for w in env.out_words if w in set(env.expect[src])]
        assert mine == env.expect[src], f"source {src}: words out of order or changed"
    assert sum(env.drops_seen) == 2 * len(present_sources())
