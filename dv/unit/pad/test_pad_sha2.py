"""SHA-2 framing (FIPS 180-4 section 5.1) on both lanes, alone and as a dual-lane pair: every
length within 9 bytes of a block boundary for 0..2 blocks and of the length-field spill point,
random lengths; each stream is compared byte by byte and its digest, by the model's
compression function, with hashlib."""

import cocotb

from pad_bench import check_equal, check_stream, near_boundaries, start_bench
from pad_digest import sha2_blocks_digest, sha2_reference, split_blocks
from pad_frames import SHA2_ALGS, block_bytes, md_pad
from pad_job import PadJob


def check_sha2(loop, job, prefix=b"", total=None):
    total = len(job.msg) if total is None else total
    exp = md_pad(job.alg, job.msg, total)
    if check_stream(loop, job, exp):
        b = block_bytes(job.alg)
        dig = sha2_blocks_digest(job.alg, split_blocks(job.stream(), b))
        check_equal(loop, f"{job.describe()}: digest", dig, sha2_reference(job.alg, job.msg))


@cocotb.test()
async def test_pad_sha2(dut):
    loop, env, rng = await start_bench(dut, seed=101, seq_gap=0.3, hold_rate=0.05, take_max=4)
    count = 0
    for alg in SHA2_ALGS:
        b = block_bytes(alg)
        len_field = 8 if b == 64 else 16
        lens = set(near_boundaries(b, 2))
        for k in range(3):
            for d in range(-9, 10):
                n = k * b + b - len_field + d
                if n >= 0:
                    lens.add(n)
        lens.update(rng.randrange(0, 4 * b) for _ in range(6))
        lanes = (0, 1) if b == 64 else (0,)
        for i, n in enumerate(sorted(lens)):
            job = PadJob(lane=lanes[i % len(lanes)], alg=alg, msg=rng.randbytes(n))
            env.start(job)
            await env.wait_done(job)
            check_sha2(loop, job)
            count += 1
    # Dual-lane pairs: both lanes step at once (round-robin), lengths independent
    for i in range(24):
        jobs = []
        for lane in (0, 1):
            alg = rng.choice(("sha224", "sha256"))
            n = rng.choice((rng.randrange(0, 200), rng.randrange(50, 70),
                            55 + 64 * rng.randrange(3)))
            jobs.append(PadJob(lane=lane, alg=alg, msg=rng.randbytes(n)))
        for job in (jobs if i % 2 else jobs[::-1]):
            env.start(job)
        for job in jobs:
            await env.wait_done(job)
            check_sha2(loop, job)
            count += 1
    loop.log.info("%d SHA-2 jobs, %d buffer writes", count, env.writes)
    loop.check()
