"""Flushes: a lane's job is dropped at a random cycle (in prefix, key, message or padding
steps, with a block ready or not); the lane writes nothing after the flush cycle (its stage-2
word of that cycle is dropped), is idle after it, and the next job on it is framed right. A
flush of one lane of a pair leaves the other lane's job untouched."""

import cocotb

from pad_bench import check_stream, start_bench
from pad_frames import (IPAD, KECCAK_RATE, SHA2_ALGS, block_bytes, hmac_key_block, md_pad,
                        kmac_stream)
from pad_job import PadJob, hmac_job, kmac_job


def random_job(rng, lane):
    if lane:
        alg = rng.choice(("sha224", "sha256"))
    else:
        alg = rng.choice(SHA2_ALGS + ["cshake128", "cshake256"])
    msg = rng.randbytes(rng.randrange(0, 400))
    key = rng.randbytes(rng.randrange(0, 65))
    if alg.startswith("cshake"):
        return kmac_job(lane, alg, msg, key, rng.randbytes(rng.randrange(0, 200)),
                        8 * rng.randrange(0, 100))
    if rng.random() < 0.5:
        return hmac_job(lane, alg, msg, key)
    return PadJob(lane=lane, alg=alg, msg=msg)


def expected(job):
    if job.alg.startswith("cshake"):
        return kmac_stream(job.alg, job.key, job.aux, job.msg, job.kmac_l)
    if job.mac:
        kb = hmac_key_block(job.alg, job.key, IPAD)
        return md_pad(job.alg, kb + job.msg, len(kb) + len(job.msg))
    return md_pad(job.alg, job.msg, len(job.msg))


@cocotb.test()
async def test_pad_flush(dut):
    loop, env, rng = await start_bench(dut, seed=707, seq_gap=0.3, key_gap=0.3,
                                       hold_rate=0.05, take_max=5)
    env.check_dead = True
    count = 0
    for i in range(120):
        pair = i % 3 == 2
        lane = 0 if not pair else rng.randrange(2)
        if pair:
            victim = PadJob(lane=lane, alg=rng.choice(("sha224", "sha256")),
                            msg=rng.randbytes(rng.randrange(0, 400)))
            other = random_job(rng, lane ^ 1)
            while other.alg not in ("sha224", "sha256"):
                other = random_job(rng, lane ^ 1)
            env.start(other)
        else:
            victim = random_job(rng, lane)
        env.start(victim)
        await env.loop.cycles(rng.randrange(1, 8 + 2 * len(victim.msg) // 8 + 40))
        if env.done[lane] and env.active[lane] is victim:
            await env.wait_done(victim)
            check_stream(loop, victim, expected(victim))
        else:
            env.flush(lane)
            await env.loop.cycles(3)
            count += 1
            if (env.rd["idle_o"]() >> lane) & 1 == 0:
                loop.error(f"{victim.describe()}: lane not idle after the flush")
        if pair:
            await env.wait_done(other)
            check_stream(loop, other, expected(other))
        clean = random_job(rng, lane)
        env.start(clean)
        await env.wait_done(clean)
        check_stream(loop, clean, expected(clean))
    loop.log.info("%d flushes, %d buffer writes", count, env.writes)
    loop.check()
