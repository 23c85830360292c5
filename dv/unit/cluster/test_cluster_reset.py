"""Reset under traffic: rst_ni asserted between clock edges mid-block, timed from the core
command channel at cycle offsets into a running block (a SHA-224/256 pair in lockstep, SHA-512,
SHA-384, a SHAKE256 / cSHAKE128 / SHA3-256 permutation), while both lanes absorb, and while an
XOF output is stalled by backpressure. After each reset the cluster is idle (no output, no read
command, no busy lane), nothing of the discarded jobs comes out (no word or read command for a
job id not running), and clean jobs on both lanes are correct. Then eight resets at random
cycles (half of them between clock edges) under random traffic, each followed by a check set
of jobs."""

import cocotb

from cluster_env import ClusterEnv


async def reset_in_block(env, jobs, offset, min_blocks=3):
    """Submit jobs; reset (between edges) `offset` cycles after the start of the core's
    min_blocks-th block."""
    first = len(env.probe.taken)
    env.submit(jobs)
    ok = await env.loop.wait_for(lambda: len(env.probe.taken) >= first + min_blocks, 100_000,
                                 f"{jobs[0].label}: block {min_blocks} started")
    if not ok:
        return
    t0 = env.probe.taken[first + min_blocks - 1]
    await env.loop.cycles(max(0, t0 + offset - env.loop.cycle))
    busy = env.driver.busy
    await env.reset(3, mid_cycle=True)
    env.log.info("reset %d cycles into block %d of %s (lane_busy_o %s)", offset, min_blocks,
                 [j.label for j in jobs], busy)


@cocotb.test()
async def test_cluster_reset(dut):
    env = ClusterEnv(dut, seed=1706, job_gap_prob=0.0, early_prob=0.0, probe=True,
                     watchdog_cycles=500_000)
    await env.start()
    mk = env.make_job
    rng = env.rng
    # Mid-block resets, each followed by clean jobs on both lanes.
    env.resp.gap_prob = [0.0, 0.0]
    cases = [(("sha256", "sha224"), 5), (("sha256", "sha256"), 40), (("sha224", "sha256"), 66),
             (("sha512",), 30), (("sha384",), 82), (("shake256",), 11), (("cshake128",), 23),
             (("sha3_256",), 0)]
    for algs, offset in cases:
        jobs = [mk(a, rng.randrange(1000, 2000), n=b"N" if a.startswith("cshake") else b"",
                   s=b"S" if a.startswith("cshake") else b"") for a in algs]
        await reset_in_block(env, jobs, offset)
        await env.run([mk("sha256", rng.randrange(300)), mk("sha224", rng.randrange(300)),
                       mk(algs[0], rng.randrange(500)), mk("shake128", 3, 170)],
                      what=f"check set after a reset {offset} cycles into a {algs} block")
    env.resp.gap_prob = [0.3, 0.3]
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
    algs = ("sha256", "sha224", "sha512", "sha3_256", "shake256", "cshake128", "sha384")
    for k in range(8):
        env.submit([mk(rng.choice(algs), rng.randrange(2000)) for _ in range(6)])
        await env.loop.cycles(rng.randrange(1, 3000))
        await env.reset(rng.randrange(1, 4), mid_cycle=bool(k % 2))
        await env.run([mk("sha256", 100), mk("sha224", 70), mk("sha3_512", 20),
                       mk("shake128", 3, 170)], what=f"check set after random reset {k}")
    env.summary("reset")
    env.finish()
