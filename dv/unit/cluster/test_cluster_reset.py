"""Reset under traffic: rst_ni asserted between edges while both lanes absorb, and while an XOF
output is stalled by backpressure; the cluster comes back idle (no output, no read command, no
busy lane), discards what was in flight and runs the next jobs correctly; then eight resets at
random cycles (half of them between clock edges) under random traffic, each followed by a check
set of jobs."""

import cocotb

from cluster_env import ClusterEnv


@cocotb.test()
async def test_cluster_reset(dut):
    env = ClusterEnv(dut, seed=1706, job_gap_prob=0.0, early_prob=0.0)
    await env.start()
    mk = env.make_job
    a, b = mk("sha256", 5000), mk("sha224", 4000)
    env.submit([a, b])
    await env.loop.wait_for(lambda: a.beats_sent > 40 and b.beats_sent > 40, 100_000,
                            "both lanes absorbing")
    await env.reset(3, mid_cycle=True)
    await env.run([mk("sha256", 100), mk("sha256", 200), mk("sha3_384", 300)],
                  what="after reset 1")
    env.sb.ready_prob = 0.1
    x = mk("shake256", 50, 3000)
    env.submit([x])
    await env.loop.wait_for(lambda: len(x.out) > 100, 200_000, "XOF output")
    await env.reset(2, mid_cycle=True)
    env.sb.ready_prob = 0.8
    s = mk("sha512", 1000)
    env.submit([s])
    await env.loop.wait_for(lambda: s.beats_sent > 10, 100_000, "SHA-512 absorbing")
    await env.reset(4)
    jobs = [mk("sha256", 64), mk("sha224", 55), mk("sha512_256", 129), mk("shake128", 0, 200),
            mk("cshake256", 20, 20, b"n", b"s")]
    await env.run(jobs, what="after reset 3")
    # Random resets: random traffic, reset at a random cycle, then a check set.
    rng = env.rng
    algs = ("sha256", "sha224", "sha512", "sha3_256", "shake256", "cshake128", "sha384")
    for k in range(8):
        env.submit([mk(rng.choice(algs), rng.randrange(2000)) for _ in range(6)])
        await env.loop.cycles(rng.randrange(1, 3000))
        await env.reset(rng.randrange(1, 4), mid_cycle=bool(k % 2))
        await env.run([mk("sha256", 100), mk("sha224", 70), mk("sha3_512", 20),
                       mk("shake128", 3, 170)], what=f"check set after random reset {k}")
    env.summary("reset")
    env.finish()
