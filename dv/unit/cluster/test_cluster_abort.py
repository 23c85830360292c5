"""abort_i: one lane of a SHA-256 pair aborted mid-block while the other lane completes (both
ways round): after a given number of read beats, and timed from the core command channel at
cycle offsets 0..67 into a block pair that runs in lockstep (load, rounds, chaining update),
with the other lane's digest, byte count and STATUS checked and the lanes reused afterwards;
a SHA-512 and a SHAKE256 job aborted mid-absorb and mid-block; an XOF job aborted while its
output is stalled (its DATA so far must be a correct prefix). An aborted job ends ABORTED with
no DATA when aborted before its output, its read data is drained, and the next jobs on both
lanes are correct. An abort of an idle lane has no effect."""

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv
from hce_codes import ST_ABORTED, ST_OK


async def abort_mid_absorb(env, victim, others, beats):
    """Submit victim (and others), abort victim's lane after `beats` of its read beats."""
    env.submit([victim] + others)
    ok = await env.loop.wait_for(lambda: victim.beats_sent >= beats, 200_000,
                                 f"{victim.label}: {beats} read beats")
    if not ok:
        return
    if victim.reads_complete() and victim.beats_sent >= victim.beats_total:
        env.loop.error(f"{victim.label}: read finished before the abort; make it longer")
    victim.exp_status = ST_ABORTED
    env.abort(victim.lane)
    await env.run([], what=f"abort of {victim.label}")
    if victim.status != ST_ABORTED:
        env.loop.error(f"{victim.label}: status {victim.status} after abort mid-absorb")
    if victim.data_words:
        env.loop.error(f"{victim.label}: {victim.data_words} DATA words after abort mid-absorb")


async def abort_in_block(env, victim, others, offset, min_block=3):
    """Submit victim (and others); abort the victim's lane `offset` cycles after the start
    (bb_taken) of the min_block-th CORE_BLOCK that holds the victim's lane."""
    start = env.loop.cycle
    env.submit([victim] + others)
    ok = await env.loop.wait_for(lambda: victim.lane is not None and len(
        [1 for _, m in env.probe.blocks_since(start) if m >> victim.lane & 1]) >= min_block,
        200_000, f"{victim.label}: block {min_block} issued")
    if not ok:
        return
    issued, mask = [(c, m) for c, m in env.probe.blocks_since(start)
                    if m >> victim.lane & 1][min_block - 1]
    # The block starts at the first bb_taken at or after its command's issue (the core queues
    # one command beyond the running one).
    ok = await env.loop.wait_for(lambda: any(t >= issued for t in env.probe.taken[-3:]),
                                 1000, f"{victim.label}: block {min_block} started")
    if not ok:
        return
    t0 = [t for t in env.probe.taken if t >= issued][0]
    await env.loop.cycles(max(0, t0 + offset - env.loop.cycle))
    if victim.status is not None or victim.data_words:
        env.loop.error(f"{victim.label}: finished before the abort; make it longer")
        return
    victim.exp_status = ST_ABORTED
    env.abort(victim.lane)
    await env.run([], what=f"abort of {victim.label} {offset} cycles into a block")
    env.log.info("%s on lane %d aborted %d cycles into a CORE_BLOCK with lane mask %s: "
                 "status %s, others %s", victim.label, victim.lane, offset, bin(mask),
                 victim.status, [(o.label, o.lane, o.status) for o in others])
    if victim.status != ST_ABORTED or victim.data_words:
        env.loop.error(f"{victim.label}: status {victim.status}, {victim.data_words} DATA "
                       f"words after an abort {offset} cycles into a block")
    for other in others:
        if other.status != ST_OK or len(other.out) != other.out_len:
            env.loop.error(f"{other.label}: the other lane's job ended {other.status} with "
                           f"{len(other.out)} bytes after the abort of {victim.label}")


@cocotb.test()
async def test_cluster_abort(dut):
    env = ClusterEnv(dut, seed=1504, job_gap_prob=0.0, early_prob=0.0, probe=True,
                     watchdog_cycles=600_000)
    await env.start()
    mk = env.make_job
    # One lane of a lockstep pair aborted at a given cycle of a block (block load, pre-add,
    # rounds 0..63, chaining steps), with ideal inputs so that the pair is in lockstep; the
    # other lane's job completes and is checked; then both lanes run clean jobs.
    env.resp.gap_prob = [0.0, 0.0]
    env.resp.cmd_ready_prob = 1.0
    for i, offset in enumerate((0, 1, 2, 17, 33, 50, 64, 65, 66, 67)):
        victim_lane = i % 2
        a = mk(env.rng.choice(("sha224", "sha256")), env.rng.randrange(900, 1400))
        b = mk(env.rng.choice(("sha224", "sha256")), env.rng.randrange(900, 1400))
        victim, other = (a, b) if victim_lane == 0 else (b, a)
        a.force_lane = 0
        b.force_lane = 1
        env.submit([other])
        await abort_in_block(env, victim, [], offset)
        if other.status != ST_OK:
            env.loop.error(f"{other.label}: the other lane's job ended {other.status}")
        await env.run([mk("sha256", 200), mk("sha224", 130)], what="pair after a mid-block "
                      "abort")
    # 64-bit and Keccak jobs aborted inside a block.
    for alg, offset in (("sha512", 40), ("sha384", 83), ("shake256", 12), ("sha3_512", 23)):
        await abort_in_block(env, mk(alg, 2000, 100 if model.is_xof(alg) else None), [],
                             offset)
        await env.run([mk("sha256", 70), mk(alg, 100)], what=f"jobs after the {alg} abort")
    env.resp.gap_prob = [0.3, 0.3]
    env.resp.cmd_ready_prob = 0.8
    # Lane 1 of a pair aborted, lane 0 completes; then the mirror image.
    for victim_first in (False, True):
        a = mk("sha256", 4000)
        b = mk("sha256", 3000)
        if victim_first:
            await abort_mid_absorb(env, a, [b], 40)
        else:
            env.submit([a])
            await env.loop.wait_for(lambda: a.accept_cycle is not None, 1000, "first job")
            await abort_mid_absorb(env, b, [], 40)
        for job in (a, b):
            env.log.info("%s lane %s status %s", job.label, job.lane, job.status)
        if a.lane == b.lane:
            env.loop.error("the pair did not run on two lanes")
    # 64-bit and Keccak jobs aborted mid-absorb.
    await abort_mid_absorb(env, mk("sha512", 5000), [], 60)
    await abort_mid_absorb(env, mk("shake256", 6000, 200), [], 100)
    await abort_mid_absorb(env, mk("cshake128", 3000, 50, b"N", b"custom"), [], 50)
    # Aborted after all its read data has arrived, before any output (the core still runs
    # the last blocks): must still end ABORTED with no DATA.
    for alg, length, out_len in (("sha256", 135, None), ("sha512", 300, None),
                                 ("sha3_256", 400, None), ("shake256", 600, 300)):
        job = mk(alg, length, out_len)
        env.resp.gap_prob = [0.0, 0.0]
        env.submit([job])
        ok = await env.loop.wait_for(
            lambda: job.reads_complete() and job.beats_sent == job.beats_total and
            job.beats_total > 0, 20_000, f"{job.label}: all read data delivered")
        await env.loop.cycles(3)
        if ok and job.status is None and job.data_words == 0:
            job.exp_status = ST_ABORTED
            env.abort(job.lane)
            await env.run([], what=f"abort after the reads of {job.label}")
            if job.status != ST_ABORTED or job.data_words:
                env.loop.error(f"{job.label}: aborted after its read data arrived and before "
                               f"any output (accepted at cycle {job.accept_cycle}, abort at "
                               f"{job.abort_cycle}): status {job.status}, {job.data_words} "
                               f"DATA words, STATUS at cycle {job.status_cycle}")
        else:
            await env.run([], what=job.label)
            env.loop.error(f"{job.label}: could not place the abort after the reads")
        env.resp.gap_prob = [0.3, 0.3]
    # Aborted while its output waits (output held off by out_ready_i low long after the
    # digest is ready, lane still busy): ABORTED; at most the one DATA word already presented
    # on out_o (valid must be held until it transfers) may still go out.
    for alg, length, out_len in (("sha256", 0, None), ("sha512", 100, None),
                                 ("sha3_512", 1, None), ("shake128", 10, 1000)):
        job = mk(alg, length, out_len)
        env.sb.ready_prob = 0.0
        env.submit([job])
        await env.loop.wait_for(lambda: job.accept_cycle is not None, 10_000, "accept")
        await env.loop.cycles(400)
        presented = int(dut.out_valid_o.value)
        busy = env.driver.busy[job.lane]
        job.exp_status = ST_ABORTED
        env.abort(job.lane)
        await env.loop.cycles(3)
        env.sb.ready_prob = 0.8
        await env.run([], what=f"abort of {job.label} with its output held")
        if job.status != ST_ABORTED or job.data_words > presented:
            env.loop.error(f"{job.label}: aborted 400 cycles after acceptance with its output "
                           f"held off (lane_busy_o {busy}, out_valid_o {presented}): status "
                           f"{job.status}, {job.data_words} DATA words")
    # XOF aborted during its output: the DATA seen must be a correct prefix.
    env.sb.ready_prob = 0.05
    x = mk("shake128", 100, 2000)
    x.abort_ok = True
    env.submit([x])
    await env.loop.wait_for(lambda: len(x.out) >= 64, 200_000, "XOF output started")
    env.abort(0)
    await env.run([], what="abort during output")
    env.sb.ready_prob = 0.8
    if x.status != ST_ABORTED:
        before = x.data_words - x.words_after_abort
        env.loop.error(f"{x.label}: aborted during its output (after {before} DATA words) "
                       f"ended status {x.status} with {x.words_after_abort} more DATA words "
                       f"after the abort")
    # Abort of an idle lane, then clean jobs on both lanes.
    env.abort(1)
    await env.loop.cycles(5)
    jobs = [mk("sha256", 700), mk("sha224", 300), mk("sha512", 260), mk("sha3_256", 500),
            mk("sha256", 64), mk("sha256", 65)]
    await env.run(jobs, what="jobs after aborts")
    env.summary("abort")
    env.finish()
