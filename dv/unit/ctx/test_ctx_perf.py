"""Word rates (the unit page's figures): one port saving streams one word per cycle; a save
on one port and a restore on another run at one word per cycle each; all ports saving (or
restoring) at once share the port word by word (each port one word every NUM_CORES cycles, the
RAM port busy every cycle); the same with the scrub enabled at interval 1 (no user cycle lost);
no request waits more than NUM_CORES - 1 cycles (checked in every cycle by the environment)."""

import cocotb

from ctx_tb import NUM_CONTEXTS, NUM_CORES, W_USED, CtxEnv, scrub_word


async def timed(env, **kw):
    start = env.cycle
    taken0 = list(env.taken)
    first = [None] * NUM_CORES
    last = [None] * NUM_CORES
    while not env.idle_ports():
        await env.step(**kw)
        for p in range(NUM_CORES):
            if env.taken[p] != taken0[p]:
                if first[p] is None:
                    first[p] = env.cycle
                last[p] = env.cycle
    return start, first, last


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_rates(dut):
    env = CtxEnv(dut, seed=21)
    await env.start()
    words = W_USED  # 48 words and META
    # One port saving.
    env.save(0, 0)
    _, first, last = await timed(env)
    assert last[0] - first[0] == words - 1, f"single save: {last[0] - first[0] + 1} cycles"
    await env.drain(8)
    if NUM_CORES > 1:
        # Save on port 0 and restore on port 1 at the same time.
        env.save(0, 1)
        env.restore(1, 0)
        _, first, last = await timed(env)
        for p in (0, 1):
            assert last[p] - first[p] == words - 1, f"port {p}: {last[p] - first[p] + 1} cycles"
        await env.drain(8)
    for scrub in (0, scrub_word(1, 1)):
        for kind in ("save", "restore"):
            for p in range(NUM_CORES):
                slot = (p + 2) % NUM_CONTEXTS
                if kind == "save":
                    env.save(p, slot)
                else:
                    env.restore(p, slot)
            start, first, last = await timed(env, scrub=scrub)
            total = max(last) - min(first) + 1
            assert total == NUM_CORES * words, f"{kind} x{NUM_CORES}: {total} cycles"
            await env.drain(8)
    await env.step(scrub=0)
    await env.drain()
    dut._log.info(f"max wait {env.max_wait} cycles")
    assert env.max_wait <= NUM_CORES - 1
    env.finish()
