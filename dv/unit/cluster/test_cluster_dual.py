"""Dual-lane pairs with unequal lengths: SHA-224/256 jobs presented on lanes 0 and 1 together,
including pairs where one lane's 64-bit length field spills into an extra block (55/56, 119/120
bytes...) while the other finishes, a short job on one lane beside a long one, and a new job
refilling a lane while the other still runs."""

import cocotb

from cluster_env import ClusterEnv


@cocotb.test()
async def test_cluster_dual(dut):
    env = ClusterEnv(dut, seed=1403, job_gap_prob=0.0, early_prob=0.0)
    await env.start()
    rng = env.rng
    pairs = [(55, 56), (56, 55), (119, 120), (120, 119), (0, 64), (64, 0), (63, 64),
             (1, 4000), (3000, 5), (183, 184), (500, 501), (rng.randrange(2000),
                                                            rng.randrange(2000))]
    for n0, n1 in pairs:
        a0 = rng.choice(("sha224", "sha256"))
        a1 = rng.choice(("sha224", "sha256"))
        j0 = env.make_job(a0, n0)
        j1 = env.make_job(a1, n1)
        await env.run([j0, j1], what=f"pair {n0}/{n1}")
        if None in (j0.accept_cycle, j1.accept_cycle, j0.status_cycle, j1.status_cycle):
            continue
        if j1.accept_cycle > j0.status_cycle or j0.accept_cycle > j1.status_cycle:
            env.loop.error(f"pair {n0}/{n1}: the two SHA-224/256 jobs did not run at the same "
                           f"time (lanes {j0.lane}/{j1.lane})")
    # A stream of SHA-224/256 jobs of random lengths: lanes refill as they free up.
    jobs = [env.make_job(rng.choice(("sha224", "sha256")), rng.randrange(1500))
            for _ in range(30)]
    await env.run(jobs, what="SHA-224/256 stream")
    overlap = 0
    for a in jobs:
        for b in jobs:
            if a is not b and a.lane != b.lane and None not in (a.accept_cycle, b.accept_cycle,
                                                                 a.status_cycle) and \
                    a.accept_cycle < b.accept_cycle < a.status_cycle:
                overlap += 1
    env.log.info("dual: %d overlapping job pairs in the stream of %d", overlap, len(jobs))
    if overlap == 0:
        env.loop.error("no two SHA-224/256 jobs ran at the same time on the two lanes")
    # Lane rules: jobs presented before their rule holds must wait for job_ready_o.
    for first, first_lane, second, second_lane in [("sha256", 1, "sha512", 0),
                                                   ("sha256", 0, "sha3_256", 0),
                                                   ("sha512", 0, "sha256", 1),
                                                   ("shake128", 0, "sha224", 0),
                                                   ("sha224", 1, "sha256", 1)]:
        a = env.make_job(first, 3000)
        a.force_lane = first_lane
        b = env.make_job(second, 100)
        b.force_lane = second_lane
        b.present_early = True
        env.submit([a])
        await env.loop.wait_for(lambda: a.accept_cycle is not None, 10_000, "first job")
        await env.loop.cycles(20)
        await env.run([b], what=f"{second} on lane {second_lane} beside {first} on lane "
                                f"{first_lane}")
        if b.accept_cycle is not None and a.status_cycle is not None and \
                b.accept_cycle < a.accept_cycle + 20:
            env.loop.error(f"{second} accepted at cycle {b.accept_cycle}, only "
                           f"{b.accept_cycle - a.accept_cycle} cycles after {first}")
    env.summary("dual")
    env.finish()
