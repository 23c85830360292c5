"""HMAC key blocks (FIPS 198-1 section 4) for the six SHA-2 functions: keys of 0, 1, 55, 56,
63, 64 bytes and random lengths from the key port, on both lanes for SHA-224/256 (also as a
dual-lane pair); the inner pass ((K || 0..) xor ipad || m) and the outer pass ((K || 0..)
xor opad || inner digest) are compared byte by byte with the framing, the inner digest (model
compression) with hashlib over the same bytes, and the outer digest with hmac."""

import cocotb

from pad_bench import check_equal, check_stream, start_bench
from pad_digest import hmac_reference, sha2_blocks_digest, sha2_reference, split_blocks
from pad_frames import IPAD, OPAD, SHA2_ALGS, block_bytes, hmac_key_block, md_pad
from pad_job import hmac_job

KEY_LENS = (0, 1, 55, 56, 63, 64)


def expected(job, pad_byte):
    kb = hmac_key_block(job.alg, job.key, pad_byte)
    return md_pad(job.alg, kb + job.msg, len(kb) + len(job.msg)), kb


async def run_hmac(loop, env, lane, alg, key, msg):
    """Inner then outer pass on one lane; returns True when both match."""
    inner = hmac_job(lane, alg, msg, key)
    env.start(inner)
    await env.wait_done(inner)
    exp, kb = expected(inner, IPAD)
    if not check_stream(loop, inner, exp):
        return False
    b = block_bytes(alg)
    dig = sha2_blocks_digest(alg, split_blocks(inner.stream(), b))
    if not check_equal(loop, f"{inner.describe()}: inner digest", dig,
                       sha2_reference(alg, kb + msg)):
        return False
    outer = hmac_job(lane, alg, dig, key, outer=True)
    env.start(outer)
    await env.wait_done(outer)
    exp, _ = expected(outer, OPAD)
    if not check_stream(loop, outer, exp):
        return False
    mac = sha2_blocks_digest(alg, split_blocks(outer.stream(), b))
    return check_equal(loop, f"{outer.describe()}: HMAC", mac, hmac_reference(alg, key, msg))


@cocotb.test()
async def test_pad_hmac(dut):
    loop, env, rng = await start_bench(dut, seed=303, seq_gap=0.25, key_gap=0.3,
                                       hold_rate=0.05, take_max=4)
    count = 0
    for alg in SHA2_ALGS:
        b = block_bytes(alg)
        lanes = (0, 1) if b == 64 else (0,)
        key_lens = list(KEY_LENS) + [rng.randrange(2, 65) for _ in range(3)]
        for lane in lanes:
            for i, kl in enumerate(key_lens):
                ln = (0, 1, b - 9, b - 8, b, b + 55, rng.randrange(0, 3 * b))[i % 7]
                await run_hmac(loop, env, lane, alg, rng.randbytes(kl), rng.randbytes(ln))
                count += 1
    # Dual-lane pairs: both lanes frame their key blocks and messages at once
    for i in range(12):
        jobs = []
        for lane in (0, 1):
            alg = rng.choice(("sha224", "sha256"))
            key = rng.randbytes(rng.choice(KEY_LENS + (rng.randrange(65),)))
            jobs.append(hmac_job(lane, alg, rng.randbytes(rng.randrange(0, 150)), key,
                                 outer=bool(i & 1)))
        for job in jobs:
            env.start(job)
        for job in jobs:
            await env.wait_done(job)
            exp, _ = expected(job, OPAD if job.mac == 2 else IPAD)
            check_stream(loop, job, exp)
            count += 1
    loop.log.info("%d HMAC runs, %d buffer writes", count, env.writes)
    loop.check()
