"""Rebase starts (CHAIN and TREE passes after the first, SHA-2 midstate): the first pass takes the
prefix count P from restore writes (resumed start, lane held), the following passes start with
rebase and count from P again, whatever the previous pass added; a plain start counts from 0
and leaves the base alone, and a rebase after a non-final part starts a new block (word index
and packer cleared, with or without resume); a new restore replaces the base. P of 0..3 blocks
is checked with the digest of prefix || message (model compression from the prefix midstate,
hashlib); P near 2^61 (SHA-224/256), just below 2^64 (SHA-512 family, the count carries into
its high word during the pass) and above 2^64 (SHA-512 family, high word restored) by the
length field only."""

import cocotb

from pad_bench import check_equal, check_stream, start_bench
from pad_digest import sha2_blocks_digest, sha2_blocks_state, sha2_reference, split_blocks
from pad_env import RS_CNT_HI, RS_CNT_LO, RS_TAIL
from pad_frames import SHA2_ALGS, block_bytes, md_pad
from pad_job import PadJob

MASK64 = (1 << 64) - 1


async def restore_count(env, lane, count, tail):
    env.restore(lane, RS_CNT_LO, count & MASK64)
    env.restore(lane, RS_CNT_HI, count >> 64)
    if tail:
        env.restore(lane, RS_TAIL, 0, widx=0, nbytes=0)
    await env.wait_restored()


async def pass_job(loop, env, job, base, prefix, first=False, tail=False):
    if first:
        env.hold_force[job.lane] = True
        env.start(job)
        await restore_count(env, job.lane, base, tail)
        env.hold_force[job.lane] = False
    else:
        env.start(job)
    await env.wait_done(job)
    exp = md_pad(job.alg, job.msg, base + len(job.msg))
    if check_stream(loop, job, exp) and prefix is not None:
        b = block_bytes(job.alg)
        mid = sha2_blocks_state(job.alg, split_blocks(prefix, b))
        dig = sha2_blocks_digest(job.alg, split_blocks(job.stream(), b), mid)
        check_equal(loop, f"{job.describe()}: digest from the midstate", dig,
                    sha2_reference(job.alg, prefix + job.msg))


@cocotb.test()
async def test_pad_rebase(dut):
    loop, env, rng = await start_bench(dut, seed=505, seq_gap=0.25, hold_rate=0.05, take_max=3)
    count = 0
    for alg in SHA2_ALGS:
        b = block_bytes(alg)
        lanes = (0, 1) if b == 64 else (0,)
        big = (1 << 61) - 4 * b if b == 64 else (1 << 64) - 2 * b
        for lane in lanes:
            # SHA-512 family: also a base whose high word is set (128-bit length field)
            bases = (0, b, 2 * b, 3 * b, big) + (() if b == 64 else ((1 << 64) + 3 * b,))
            for k, base in enumerate(bases):
                prefix = rng.randbytes(base) if base < (1 << 20) else None
                first = PadJob(lane=lane, alg=alg, msg=rng.randbytes(rng.randrange(1, 3 * b)),
                               resume=True)
                await pass_job(loop, env, first, base, prefix, first=True, tail=bool(k & 1))
                for j in range(3):
                    n = rng.choice((1, b - 9, b - 8, b, 2 * b + 5, rng.randrange(1, 3 * b)))
                    job = PadJob(lane=lane, alg=alg, msg=rng.randbytes(n), rebase=True,
                                 resume=bool(j & 1))
                    await pass_job(loop, env, job, base, prefix)
                    count += 1
                # a plain start counts from 0 (here a non-final part that leaves a partial block
                # and packer bytes behind); the base stays for the next rebase, which starts
                # a new block
                plain = PadJob(lane=lane, alg=alg, part=True,
                               msg=rng.randbytes(rng.randrange(1, 3 * b) | 1))
                env.start(plain)
                await env.wait_done(plain)
                whole = len(plain.msg) - len(plain.msg) % b
                check_stream(loop, plain, plain.msg[:whole], final_part=False)
                job = PadJob(lane=lane, alg=alg, msg=rng.randbytes(rng.randrange(1, 2 * b)),
                             rebase=True, resume=bool(k & 1))
                await pass_job(loop, env, job, base, prefix)
                count += 3
    # Both lanes of a pair with their own bases
    for i in range(8):
        jobs = []
        bases = []
        for lane in (0, 1):
            alg = rng.choice(("sha224", "sha256"))
            base = 64 * rng.randrange(0, 4)
            prefix = rng.randbytes(base)
            first = PadJob(lane=lane, alg=alg, msg=rng.randbytes(rng.randrange(1, 100)),
                           resume=True)
            await pass_job(loop, env, first, base, prefix, first=True)
            jobs.append(PadJob(lane=lane, alg=alg, msg=rng.randbytes(rng.randrange(1, 200)),
                               rebase=True))
            bases.append((base, prefix))
        for job in jobs:
            env.start(job)
        for job, (base, prefix) in zip(jobs, bases):
            await env.wait_done(job)
            exp = md_pad(job.alg, job.msg, base + len(job.msg))
            check_stream(loop, job, exp)
            count += 1
    loop.log.info("%d rebase passes, %d buffer writes", count, env.writes)
    loop.check()
