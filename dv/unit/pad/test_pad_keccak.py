"""Sponge framing (FIPS 202 sections 5.1 and 6, SP 800-185 section 3.3) on lane 0: SHA3-*, SHAKE*,
cSHAKE* with random N and S (empty N and S: plain SHAKE suffix), every message length within 9
bytes of a rate boundary for 0..2 blocks, random lengths; N and S of 8 KiB and more (three-byte
length encodings); each stream is compared byte by byte and its output, absorbed and squeezed
by the model's Keccak-f, with hashlib and pycryptodome."""

import cocotb

from pad_bench import check_equal, check_stream, near_boundaries, start_bench
from pad_digest import keccak_blocks_output, keccak_reference, split_blocks
from pad_frames import KECCAK_ALGS, KECCAK_RATE, cshake_prefix, keccak_suffix, sponge_pad
from pad_job import PadJob, cshake_job


def check_keccak(loop, job, n=b"", s=b""):
    rate = KECCAK_RATE[job.alg]
    pfx = cshake_prefix(job.alg, n, s) if (n or s) else b""
    exp = sponge_pad(rate, pfx + job.msg, keccak_suffix(job.alg, plain=job.xof_plain))
    if check_stream(loop, job, exp):
        ref = keccak_reference(job.alg, job.msg, 64, n=n, s=s)
        out = keccak_blocks_output(job.alg, split_blocks(job.stream(), rate), len(ref))
        check_equal(loop, f"{job.describe()}: output", out, ref)


@cocotb.test()
async def test_pad_keccak(dut):
    loop, env, rng = await start_bench(dut, seed=202, seq_gap=0.3, hold_rate=0.05, take_max=4)
    count = 0
    for alg in KECCAK_ALGS:
        rate = KECCAK_RATE[alg]
        lens = sorted(set(near_boundaries(rate, 2)) |
                      {rng.randrange(0, 3 * rate) for _ in range(4)})
        for i, ln in enumerate(lens):
            msg = rng.randbytes(ln)
            if alg.startswith("cshake"):
                kind = i % 4
                n = b"" if kind == 0 else rng.randbytes(rng.choice((1, 7, 8, 9, 30)))
                s = b"" if kind in (0, 1) else rng.randbytes(rng.randrange(0, 2 * rate))
                if kind == 3:
                    n, s = b"", rng.randbytes(rng.randrange(1, 40))
                job = cshake_job(0, alg, msg, n, s)
            else:
                n = s = b""
                job = PadJob(lane=0, alg=alg, msg=msg)
            env.start(job)
            await env.wait_done(job)
            check_keccak(loop, job, n, s)
            count += 1
    # N and S that span several blocks
    for alg in ("cshake128", "cshake256"):
        # 8192 bytes and more: three-byte left_encode (8 len >= 2^16)
        for ln_n, ln_s in ((0, 300), (200, 0), (150, 170), (1, 600), (8191, 8192), (0, 9000)):
            n, s = rng.randbytes(ln_n), rng.randbytes(ln_s)
            job = cshake_job(0, alg, rng.randbytes(rng.randrange(0, 400)), n, s)
            env.start(job)
            await env.wait_done(job)
            check_keccak(loop, job, n, s)
            count += 1
    loop.log.info("%d Keccak jobs, %d buffer writes", count, env.writes)
    loop.check()
