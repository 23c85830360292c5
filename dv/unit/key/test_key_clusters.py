"""Several clusters at once: random loads and zeroizes of random slots (some out of range)
against every cluster running ACQUIRE, FETCHes and RELEASE on both lanes with random gaps and
beat backpressure, FETCHes without a hold among them. The model checks every answer, beat,
kill, pending and valid bit each cycle."""

import cocotb

from key_tb import NUM_CORES, NUM_KEYS, POL_ALL, KeyEnv


@cocotb.test(timeout_time=500, timeout_unit="ms")
async def test_random(dut):
    for seed, ready in ((501, 1.0), (502, 0.5), (503, 0.2)):
        env = KeyEnv(dut, seed=seed, beat_ready=ready)
        if seed == 501:
            await env.start()
        else:
            await env.reset()
        rng = env.rng
        for s in range(NUM_KEYS):
            env.load(s, length=rng.randint(0, 64), policy=POL_ALL)
        for _ in range(40):
            s = rng.randrange(NUM_KEYS + 1)
            if rng.random() < 0.3:
                env.zeroize(s, gap=rng.randint(0, 60))
            else:
                env.load(s, length=rng.randint(0, 70), policy=rng.getrandbits(8),
                         gap=rng.randint(0, 60))
        for p in range(NUM_CORES):
            for _ in range(25):
                lane = rng.randrange(2)
                s = rng.randrange(NUM_KEYS)
                env.acquire(p, lane, s, gap=rng.randint(0, 8))
                for _ in range(rng.randint(0, 3)):
                    env.fetch(p, lane if rng.random() < 0.9 else 1 - lane, s,
                              gap=rng.randint(0, 12))
                env.release(p, lane, gap=rng.randint(0, 20))
        await env.run_until_idle(limit=100000)
        env.finish()
        dut._log.info("seed %d: %d answers, %d beats, %d operations, kills on %s", seed,
                      len(env.responses), sum(env.beats_seen), len(env.done_ops),
                      sorted(env.kill_seen))
        assert len(env.done_ops) >= 16
