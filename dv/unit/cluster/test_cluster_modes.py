"""All twelve fixed-output modes (SHA-2, SHA-3, SHAKE128/256 at 256/512 bits) plus cSHAKE with
random N and S: every length within 9 bytes of a block/rate boundary (and of the SHA-2 length
field boundary) in the first two blocks, lengths around the last boundary below 8 KiB and
random lengths up to 8 KiB; some fixed outputs truncated. Jobs in random order so SHA-224/256
jobs pair on the two lanes; random read gaps, command stalls and output backpressure."""

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv, boundary_lengths

FIXED = model.SHA2_ALGS + model.SHA3_ALGS + ("shake128", "shake256")


def build_jobs(env):
    rng = env.rng
    jobs = []
    for alg in FIXED + ("cshake128", "cshake256"):
        bsz = model.block_bytes(alg)
        top = (8192 // bsz) * bsz
        lens = boundary_lengths(alg, max_blocks=2)
        lens += [top - 1, min(top + 1, 8192), 8192]
        lens += [rng.randrange(8193) for _ in range(2)]
        for length in lens:
            out_len = None
            n = s = b""
            if alg.startswith("cshake"):
                n = rng.randbytes(rng.choice((0, 1, rng.randrange(40))))
                s = rng.randbytes(rng.choice((0, 1, rng.randrange(60))))
                out_len = rng.randrange(1, 300)
            elif not model.is_xof(alg) and rng.random() < 0.1:
                out_len = rng.randrange(1, model.digest_bytes(alg) + 1)
            jobs.append(env.make_job(alg, length, out_len, n, s))
    rng.shuffle(jobs)
    return jobs


@cocotb.test()
async def test_cluster_modes(dut):
    env = ClusterEnv(dut, seed=1201)
    await env.start()
    jobs = build_jobs(env)
    await env.run(jobs, what=f"{len(jobs)} jobs")
    env.summary("modes")
    env.finish()
