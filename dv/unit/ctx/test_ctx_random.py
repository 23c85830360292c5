"""Random concurrent traffic from every port with random gaps (the store's own backpressure
comes from the word-by-word arbitration): whole saves, restores, single READs and WRITEs of
random words and INVALs, all on a few slots so that saves and restores of one slot from
different ports overlap; register invalidations; single- and double-bit injections on random
WRITEs. Every response is checked against the model (data, order, slot_valid, corr, uncorr),
with slot_valid_o, every invalidation report and the ECC events. The second test runs the same
with the scrub enabled at random intervals (scrub reads and write-backs in the free cycles,
stale write-backs cancelled by user writes)."""

import cocotb

from ctx_tb import (
    CODE_W,
    NUM_CONTEXTS,
    NUM_CORES,
    OP_INVAL,
    OP_READ,
    OP_WRITE,
    SLOT_WORDS,
    W_USED,
    CtxEnv,
    Req,
    scrub_word,
)


def fill_port(env, p, n_seq, slots):
    rng = env.rng
    for _ in range(n_seq):
        slot = rng.choice(slots)
        k = rng.random()
        gap = rng.choice([0, 0, 0, 1, 3])
        if k < 0.3:
            words = sorted(rng.sample(range(1, W_USED), rng.randint(1, 12)))
            env.save(p, slot, words=words, gap_max=gap)
        elif k < 0.6:
            words = sorted(rng.sample(range(0, W_USED), rng.randint(1, 12)))
            env.restore(p, slot, words=words, gap_max=gap)
        elif k < 0.8:
            for _ in range(rng.randint(1, 6)):
                w = rng.randrange(SLOT_WORDS)
                if rng.random() < 0.5:
                    env.push(p, Req(OP_READ, slot, w, gap=rng.randint(0, gap)))
                else:
                    d = rng.getrandbits(64)
                    sv = int(rng.random() < 0.2)
                    env.push(p, Req(OP_WRITE, slot, w, sv, d, gap=rng.randint(0, gap)))
        elif k < 0.9:
            env.push(p, Req(OP_INVAL, slot, gap=gap))
        else:
            env.push(p, Req(OP_READ, slot, 0, gap=rng.randint(0, 20)))


async def run_random(dut, seed, scrub, cycles, n_seq=400):
    env = CtxEnv(dut, seed=seed)
    rng = env.rng
    await env.start()
    slots = sorted(rng.sample(range(NUM_CONTEXTS), min(NUM_CONTEXTS, 3)))
    for p in range(NUM_CORES):
        fill_port(env, p, n_seq, slots)
    scrub_val = scrub_word(1, 1) if scrub else 0
    n = 0
    while not env.idle_ports():
        csr = None
        if rng.random() < 0.01:
            csr = rng.choice(slots + [s for s in (NUM_CONTEXTS, 63) if NUM_CONTEXTS <= s < 64])
        if env.inj_plan is None and rng.random() < 0.01:
            dbl = int(rng.random() < 0.3)
            env.inject_next_write(dbl, rng.randrange(CODE_W), rng.randrange(CODE_W))
        sc = None
        if scrub and n % 500 == 0:
            scrub_val = scrub_word(1, rng.choice([0, 1, 2, 3]))
            sc = scrub_val
        elif n == 0:
            sc = scrub_val
        await env.step(csr_slot=csr, scrub=sc)
        n += 1
        assert n < cycles, "watchdog: random traffic did not finish"
    await env.drain()
    env.finish()
    dut._log.info(
        f"cycles {n}, taken {env.taken}, bypass {env.bypass_reads}, injections "
        f"{len(env.inj_hits)}, user ECC events {env.user_evts}, scrub events "
        f"{len(env.scrub_evts)}, repaired seen {env.repaired}, reports {len(env.inval_pulses)}"
    )
    assert len(env.inj_hits) > 5 and env.user_evts > 0 and len(env.inval_pulses) > 10
    if NUM_CORES > 1:
        assert env.bypass_reads > 0
    return env


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_random_traffic(dut):
    await run_random(dut, seed=31, scrub=False, cycles=200000)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_random_traffic_scrub(dut):
    # Long enough for the scrub to pass over the whole RAM at least once at interval 3.
    env = await run_random(dut, seed=32, scrub=True, cycles=400000, n_seq=1200)
    assert len(env.scrub_evts) > 0, "the scrub found no injected error"
