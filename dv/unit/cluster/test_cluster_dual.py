"""Dual-lane SHA-224/256 pairs with unequal lengths.

1. Spill pairs with ideal inputs (read data every cycle, no stalls): both lanes run k blocks in
   lockstep, then one lane's message ends at 55..63 bytes past a block boundary, so that its
   64-bit length field spills into an extra block, while the other lane's message ends at
   0..55 bytes past the same boundary and finishes. Checked beside every digest and STATUS
   (the scoreboard): from the core command channel, every block of the shorter job was issued
   in lockstep with the other lane (lane mask 2'b11) but at most its first (a lane that
   starts later joins at the next block boundary), the spill lane's last blocks ran alone (its
   own lane mask), and the finishing lane's STATUS came before the spill lane's. Both
   orientations (spill on lane 0 and on lane 1), SHA-224 and SHA-256 mixed.
2. Short pairs around the spill point (55/56, 119/120, 0/64, ...) under random stalls.
3. A stream of SHA-224/256 jobs of random lengths under random stalls: lanes refill as they
   free up, and the two lanes must overlap.
4. Lane rules: jobs presented before their rule holds wait for job_ready_o."""

import cocotb

from cluster_env import ClusterEnv

SPILL_TAILS = [(55, 56), (0, 60), (40, 63), (54, 57), (1, 56), (31, 62)]


async def spill_pair(env, k, short_tail, spill_tail, spill_lane, algs):
    short = env.make_job(algs[0], 64 * k + short_tail)
    spill = env.make_job(algs[1], 64 * k + spill_tail)
    short.force_lane = 1 - spill_lane
    spill.force_lane = spill_lane
    n_short, n_spill = short.blocks(), spill.blocks()
    if n_spill != n_short + 1:
        env.loop.error(f"spill pair {short.label} / {spill.label}: {n_short} and {n_spill} "
                       f"blocks (test setup)")
    # The shorter job goes first: a lane that starts later joins at the next block boundary,
    # so the spill lane is never ahead and its extra block always runs after the other lane's
    # last block.
    start = env.loop.cycle
    await env.run([short, spill], what=f"spill pair {short.label} / {spill.label}")
    blocks = env.probe.blocks_since(start)
    masks = [m for _, m in blocks]
    both = masks.count(0b11)
    alone = [m for m in masks if m != 0b11]
    spill_mask = 1 << spill_lane
    label = (f"spill pair k={k}: {short.label} on lane {short.lane} ({n_short} blocks), "
             f"{spill.label} on lane {spill.lane} ({n_spill} blocks); CORE_BLOCK lane masks "
             f"{masks}")
    if len(masks) != n_short + n_spill - both:
        env.loop.error(f"{label}: {len(masks)} CORE_BLOCK commands")
    if both < n_short - 1:
        env.loop.error(f"{label}: only {both} blocks in lockstep")
    if not masks or masks[-1] != spill_mask:
        env.loop.error(f"{label}: the spill lane's extra block did not run alone")
    if any(m not in (0b01, 0b10) for m in alone):
        env.loop.error(f"{label}: a CORE_BLOCK without a lane")
    if None not in (short.status_cycle, spill.status_cycle) and \
            short.status_cycle > spill.status_cycle:
        env.loop.error(f"{label}: the shorter job's STATUS after the spill lane's")
    env.log.info("%s: %d in lockstep", label, both)


@cocotb.test()
async def test_cluster_dual(dut):
    env = ClusterEnv(dut, seed=1403, job_gap_prob=0.0, early_prob=0.0, probe=True,
                     watchdog_cycles=700_000)
    await env.start()
    rng = env.rng
    # 1. Spill pairs in lockstep, ideal inputs.
    env.resp.gap_prob = [0.0, 0.0]
    env.resp.cmd_ready_prob = 1.0
    env.sb.ready_prob = 1.0
    for i, (short_tail, spill_tail) in enumerate(SPILL_TAILS):
        k = rng.randrange(2, 12)
        algs = (rng.choice(("sha224", "sha256")), rng.choice(("sha224", "sha256")))
        await spill_pair(env, k, short_tail, spill_tail, i % 2, algs)
    env.resp.gap_prob = [0.3, 0.3]
    env.resp.cmd_ready_prob = 0.8
    env.sb.ready_prob = 0.8
    # 2. Short pairs around the spill point, with stalls.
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
    # 3. A stream of SHA-224/256 jobs of random lengths: lanes refill as they free up.
    env.resp.stall_prob = 0.002
    jobs = [env.make_job(rng.choice(("sha224", "sha256")), rng.randrange(1500))
            for _ in range(30)]
    await env.run(jobs, what="SHA-224/256 stream")
    env.resp.stall_prob = 0.0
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
    # 4. Lane rules: jobs presented before their rule holds must wait for job_ready_o.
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
