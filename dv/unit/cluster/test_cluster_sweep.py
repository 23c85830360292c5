"""Long sweep (not in the default set; make sweep): for every mode, every length within 9 bytes
of every block/rate boundary from 0 to 8 KiB, random XOF lengths and cSHAKE strings.
HCE_SWEEP_ALGS=sha256,shake128 limits the modes (to run the sweep in parallel processes);
HCE_SWEEP_MAX=2048 lowers the largest length (a shorter run of the same sweep)."""

import os

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv, boundary_lengths

ALGS = model.SHA2_ALGS + model.SHA3_ALGS + model.XOF_ALGS


@cocotb.test()
async def test_cluster_sweep(dut):
    env = ClusterEnv(dut, seed=2009, stall_prob=0.002, watchdog_cycles=400_000_000)
    await env.start()
    rng = env.rng
    total = 0
    algs = [a for a in os.environ.get("HCE_SWEEP_ALGS", ",".join(ALGS)).split(",") if a]
    top = int(os.environ.get("HCE_SWEEP_MAX", "8192"))
    for alg in algs:
        if alg not in ALGS:
            env.loop.error(f"unknown mode {alg} in HCE_SWEEP_ALGS")
            continue
        bsz = model.block_bytes(alg)
        jobs = []
        for length in boundary_lengths(alg, max_blocks=top // bsz + 1, limit=top):
            n = s = b""
            out_len = None
            if alg.startswith("cshake"):
                n = rng.randbytes(rng.randrange(20))
                s = rng.randbytes(rng.randrange(40))
            if model.is_xof(alg):
                out_len = rng.randrange(1, 3 * bsz)
            jobs.append(env.make_job(alg, length, out_len, n, s))
        rng.shuffle(jobs)
        await env.run(jobs, max_cycles=100_000_000, what=f"{alg} sweep")
        total += len(jobs)
        env.log.info("sweep %s: %d lengths, %d errors so far", alg, len(jobs),
                     len(env.loop.errors))
    env.summary(f"sweep of {total} jobs")
    env.finish()
