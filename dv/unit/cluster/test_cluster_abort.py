"""abort_i: one lane of a SHA-256 pair aborted mid-block while the other lane completes (both
ways round); a SHA-512 and a SHAKE256 job aborted mid-absorb; an XOF job aborted while its
output is stalled (its DATA so far must be a correct prefix). An aborted job ends ABORTED with
no DATA when aborted before its output, its read data is drained, and the next jobs on both
lanes are correct. An abort of an idle lane has no effect."""

import cocotb

from cluster_env import ClusterEnv
from hce_codes import ST_ABORTED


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


@cocotb.test()
async def test_cluster_abort(dut):
    env = ClusterEnv(dut, seed=1504, job_gap_prob=0.0, early_prob=0.0)
    await env.start()
    mk = env.make_job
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
