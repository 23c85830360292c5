"""Long fields: messages past 64 KiB (SHA-256, SHA-512, SHAKE256, side by side with a short
pair partner), XOF output of 20,000 bytes, cSHAKE with an S of 9,000 bytes (3-byte
left_encode of its bit length) and an N of 300 bytes, so that every byte, bit and block
counter is exercised beyond 16 bits."""

import cocotb

from cluster_env import ClusterEnv


@cocotb.test()
async def test_cluster_long(dut):
    env = ClusterEnv(dut, seed=2312, rd_gap_prob=0.1, out_ready_prob=0.9, watchdog_cycles=800_000)
    await env.start()
    rng = env.rng
    mk = env.make_job
    jobs = [mk("sha256", 70_001), mk("sha224", 1000), mk("sha512", 66_000),
            mk("shake256", 65_600, 200), mk("shake128", 5, 20_000),
            mk("cshake128", 100, 64, rng.randbytes(300), rng.randbytes(9000)),
            mk("cshake256", 0, 1000, b"", rng.randbytes(8192)), mk("sha3_224", 65_537)]
    await env.run(jobs, max_cycles=2_000_000, what="long jobs")
    env.summary("long")
    env.finish()
