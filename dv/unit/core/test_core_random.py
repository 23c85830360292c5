"""Random mix on fixed seeds: SHA-2 of every width on either lane, SHA-3 / SHAKE / cSHAKE with
random output lengths, squeeze positions and chunks, SHA-224/256 lane streams with in-flight
refill (a lane re-initialized while the other continues) and lane stalls, random CORE_CLEAR,
random stalls on every input and random output backpressure."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv


@cocotb.test()
async def test_core_random(dut):
    env = CoreEnv(dut, seed=1111, ready_prob=0.75, sqz_gap=0.25, cmd_gap=0.15, bb_gap=0.1)
    await env.start()
    rng = env.rng
    job = 0
    for it in range(160):
        kind = rng.random()
        if kind < 0.3:
            alg = rng.choice(model.SHA2_ALGS)
            lane = rng.choice((0, 1)) if model.sha2_word_bits(alg) == 32 else 0
            dlen = model.digest_bytes(alg)
            skip = rng.choice((0, 0, rng.randrange(dlen)))
            env.sha2_job(alg, rng.randbytes(rng.randrange(700)), job, lane, skip,
                         rng.randrange(1, dlen - skip + 1))
            job += 1
        elif kind < 0.6:
            alg = rng.choice(model.KECCAK_ALGS)
            rate = model.rate_bytes(alg)
            n = s = b""
            if alg.startswith("cshake"):
                n = rng.randbytes(rng.randrange(10))
                s = rng.randbytes(rng.randrange(30))
            if model.is_xof(alg):
                out_len = rng.randrange(1, 4 * rate)
                skip = rng.choice((0, 0, rng.randrange(rate)))
            else:
                skip = rng.choice((0, 0, rng.randrange(model.digest_bytes(alg))))
                out_len = rng.randrange(1, model.digest_bytes(alg) - skip + 1)
            env.keccak_job(alg, rng.randbytes(rng.randrange(3 * rate)), job, out_len, n, s,
                           skip=skip, chunk=rng.choice((None, None, rng.randrange(1, 60))))
            job += 1
        else:
            lane_jobs = {ln: [(rng.choice(("sha224", "sha256")),
                               rng.randbytes(rng.choice((rng.randrange(300), 55, 56, 64))))
                              for _ in range(rng.randrange(1, 4))] for ln in (0, 1)}
            job = env.lane_stream(lane_jobs, job)
        if rng.random() < 0.15:
            env.clear()
        if it % 10 == 9:
            await env.drain()
    await env.drain()
    env.log.info("random: %d jobs, %d squeeze commands, %d words", job, env.sb.chunks_done,
                 env.sb.words)
    env.finish()
