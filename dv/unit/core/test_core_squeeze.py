"""Squeeze skip and nbytes: partial digest copies of every SHA-2 width and lane, SHA-3, and XOF
output cut into random chunks (several squeeze commands per digest copy) starting at a random
squeeze position, under heavy output backpressure and random command stalls."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv


@cocotb.test()
async def test_core_squeeze(dut):
    env = CoreEnv(dut, seed=707, ready_prob=0.3, sqz_gap=0.5, cmd_gap=0.2)
    await env.start()
    rng = env.rng
    job = 0
    for alg in model.SHA2_ALGS:
        lanes = (0, 1) if model.sha2_word_bits(alg) == 32 else (0,)
        for lane in lanes:
            for skip, nbytes in [(0, 1), (1, 7), (7, 2), (3, 9), (rng.randrange(28), None)]:
                dlen = model.digest_bytes(alg)
                if nbytes is None:
                    nbytes = dlen - skip
                env.sha2_job(alg, rng.randbytes(rng.randrange(200)), job % 16, lane, skip,
                             nbytes)
                job += 1
        await env.drain()
    for alg in model.SHA3_ALGS:
        for skip in (0, 5, 17):
            env.keccak_job(alg, rng.randbytes(rng.randrange(200)), job % 16,
                           model.digest_bytes(alg) - skip, skip=skip)
            job += 1
        await env.drain()
    for alg in ("shake128", "shake256", "cshake128", "cshake256"):
        rate = model.rate_bytes(alg)
        for skip in (0, 1, rate - 1, rng.randrange(rate)):
            name = rng.randbytes(rng.randrange(6)) if alg.startswith("c") else b""
            cust = rng.randbytes(rng.randrange(1, 9)) if alg.startswith("c") else b""
            env.keccak_job(alg, rng.randbytes(rng.randrange(300)), job % 16,
                           rng.randrange(1, 3 * rate), name, cust, skip=skip,
                           chunk=rng.choice((None, 1, 8, 13, 64)))
            job += 1
        await env.drain()
    env.log.info("squeeze: %d jobs, %d commands, %d words", job, env.sb.chunks_done,
                 env.sb.words)
    env.finish()
