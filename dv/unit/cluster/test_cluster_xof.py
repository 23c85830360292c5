"""SHAKE128/256 and cSHAKE128/256 with any output length: out_len from 1 to beyond several
rate blocks (exact rate multiples and one byte either side), random N and S (including both
empty, which is SHAKE, and N or S alone), N || S spilling over a rate block; heavy output
backpressure. Every output word's byte count and burst_end follow the chunking of the
specification (chunks of one rate block).

Output length 0: the descriptor's out_len of 0 selects the default length (the programming
model), the dispatcher resolves it before the job reaches a cluster and never sends 0, and the
cluster reads a 0 as the default length. So no level of the engine produces a 0-byte XOF
output; the cluster-level case is an out_len of 0 on job_i, which must give the default
32 (128-bit variants) or 64 (256-bit variants) bytes."""

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv


@cocotb.test()
async def test_cluster_xof(dut):
    env = ClusterEnv(dut, seed=1302, out_ready_prob=0.5, stall_prob=0.002,
                     watchdog_cycles=400_000)
    await env.start()
    rng = env.rng
    jobs = []
    for alg in ("shake128", "shake256", "cshake128", "cshake256"):
        rate = model.rate_bytes(alg)
        outs = [0, 1, 7, 8, 9, 16 * 8, 16 * 8 + 1, rate - 1, rate, rate + 1, 2 * rate,
                3 * rate + 1, 5 * rate + 3, rng.randrange(1, 6 * rate), rng.randrange(1, 6 * rate)]
        for out_len in outs:
            n = s = b""
            if alg.startswith("cshake"):
                n = rng.randbytes(rng.choice((0, 0, 4, rng.randrange(30))))
                s = rng.randbytes(rng.choice((0, 3, rng.randrange(80))))
            jobs.append(env.make_job(alg, rng.randrange(0, 3 * rate), out_len, n, s))
        if alg.startswith("cshake"):
            # N || S with its bytepad prefix beyond one rate block; N only; S only.
            jobs.append(env.make_job(alg, 10, 40, rng.randbytes(rate - 3), rng.randbytes(rate)))
            jobs.append(env.make_job(alg, 0, 33, b"KMAC", b""))
            jobs.append(env.make_job(alg, 1, 65, b"", b"S"))
            jobs.append(env.make_job(alg, rng.randrange(300), 0, b"N", rng.randbytes(5)))
            jobs.append(env.make_job(alg, rng.randrange(300), rng.randrange(1, 4 * rate),
                                     rng.randbytes(rng.randrange(100, 300)),
                                     rng.randbytes(rng.randrange(200, 400))))
    rng.shuffle(jobs)
    await env.run(jobs, what=f"{len(jobs)} XOF jobs")
    env.summary("xof")
    env.finish()
