"""All twelve fixed-output modes (SHA-224/256/384/512, SHA-512/224, SHA-512/256,
SHA3-224/256/384/512, SHAKE128/256 at their default 256/512-bit outputs) plus cSHAKE128/256 with
random N and S, on message lengths from 0 to 8 KiB:
  - every length within 9 bytes of a block or rate boundary in the first two blocks, and of
    the SHA-2 point where the length field spills into an extra block (k = 0, 1, 2);
  - a deterministic sample of the boundaries beyond (sampled_far_lengths: four boundaries per
    mode spread up to 8 KiB, the offsets -9..9 rotating over the modes) and 8 KiB itself;
    the complete set of every boundary up to 8 KiB is test_cluster_sweep (make sweep);
  - one random length up to 8 KiB per mode; some fixed outputs truncated.
Jobs in random order so that SHA-224/256 jobs pair on the two lanes; random read gaps, long
read stalls, command stalls and output backpressure."""

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv, boundary_lengths, sampled_far_lengths

FIXED = model.SHA2_ALGS + model.SHA3_ALGS + ("shake128", "shake256")
MODES = FIXED + ("cshake128", "cshake256")
FAR_PER_MODE = 4


def build_jobs(env):
    rng = env.rng
    jobs = []
    for idx, alg in enumerate(MODES):
        lens = boundary_lengths(alg, max_blocks=2)
        lens += sampled_far_lengths(alg, idx, count=FAR_PER_MODE)
        lens.append(rng.randrange(8193))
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
    env = ClusterEnv(dut, seed=1201, stall_prob=0.002, watchdog_cycles=1_500_000)
    await env.start()
    jobs = build_jobs(env)
    await env.run(jobs, what=f"{len(jobs)} jobs")
    per_mode = {}
    for job in jobs:
        per_mode[job.alg] = per_mode.get(job.alg, 0) + 1
    missing = [alg for alg in MODES if not per_mode.get(alg)]
    if missing:
        env.loop.error(f"modes without a job: {missing}")
    env.log.info("modes: jobs per mode %s", per_mode)
    env.summary("modes")
    env.finish()
