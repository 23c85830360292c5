"""SHA3-224/256/384/512, SHAKE128/256 and cSHAKE (pre-padded by the model) with lengths at
every rate boundary of the first blocks; XOF output over several rate blocks (CORE_PERMUTE +
CORE_DIGEST per block), random stalls and output backpressure."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv


@cocotb.test()
async def test_core_keccak(dut):
    env = CoreEnv(dut, seed=202, ready_prob=0.7, sqz_gap=0.3, cmd_gap=0.1, bb_gap=0.1)
    await env.start()
    rng = env.rng
    job = 0
    for alg in model.SHA3_ALGS:
        rate = model.rate_bytes(alg)
        for n in sorted({0, 1, rate - 2, rate - 1, rate, rate + 1, 2 * rate - 1,
                         2 * rate + rng.randrange(rate)}):
            env.keccak_job(alg, rng.randbytes(n), job % 16)
            job += 1
            if rng.random() < 0.3:
                env.clear()
        await env.drain()
    for alg in ("shake128", "shake256"):
        rate = model.rate_bytes(alg)
        for n, out_len in [(0, 32), (1, 1), (rate - 1, rate), (rate, rate + 1),
                           (rate + 5, 3 * rate + 7), (2 * rate, 2 * rate),
                           (rng.randrange(600), rng.randrange(1, 4 * rate))]:
            env.keccak_job(alg, rng.randbytes(n), job % 16, out_len)
            job += 1
        await env.drain()
    for alg in ("cshake128", "cshake256"):
        rate = model.rate_bytes(alg)
        for _ in range(4):
            name = rng.randbytes(rng.randrange(0, 12))
            cust = rng.randbytes(rng.randrange(0, 40))
            env.keccak_job(alg, rng.randbytes(rng.randrange(0, 3 * rate)), job % 16,
                           rng.randrange(1, 3 * rate), name, cust)
            job += 1
        await env.drain()
    env.log.info("Keccak: %d jobs, %d output words", job, env.sb.words)
    if env.sb.chunks_done == 0:
        env.loop.error("no output")
    env.finish()
