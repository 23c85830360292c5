"""Masked Keccak at the core bench (make MASKED=1): SHA3-224/256/384/512, SHAKE128/256,
cSHAKE128/256 and KMAC128/256 (keys of 1 to 64 bytes) as masked jobs, with random lengths up to
8 KiB, mixed with unmasked Keccak and SHA-2 jobs on the same core; block-buffer words written as
two random shares; seed words with random gaps and a reseed every few permutations, so reseeds
fall inside jobs; every output checked against the reference model and hashlib or
pycryptodome. Then: a repeated seed word is counted once (seed_rep_o); entropy starvation (no
seed words) holds a masked job that needs a reseed, while the core stays able to finish when
entropy returns."""

import cocotb

import hce_hash_model as model
from masked_env import MaskedCoreEnv


@cocotb.test()
async def test_core_masked(dut):
    env = MaskedCoreEnv(dut, seed=515, reseed_perms=5, seed_gap=0.3, ready_prob=0.8,
                        sqz_gap=0.2, cmd_gap=0.1, bb_gap=0.1, watchdog_cycles=1_500_000)
    await env.start()
    rng = env.rng
    job = 0
    for alg in model.SHA3_ALGS:
        rate = model.rate_bytes(alg)
        for n in sorted({0, 1, rate - 1, rate, rate + 1, rng.randrange(8193)}):
            env.next_masked = rng.random() < 0.75
            env.keccak_job(alg, rng.randbytes(n), job % 16)
            job += 1
        await env.drain(max_cycles=600_000)
    for alg in ("shake128", "shake256"):
        rate = model.rate_bytes(alg)
        for n, out_len in [(0, 32), (rate, rate + 1), (rng.randrange(8193), 3 * rate + 5)]:
            env.next_masked = True
            env.keccak_job(alg, rng.randbytes(n), job % 16, out_len)
            job += 1
            env.sha2_job("sha256", rng.randbytes(rng.randrange(200)), (job + 8) % 16)
        await env.drain(max_cycles=600_000)
    for alg in ("cshake128", "cshake256"):
        rate = model.rate_bytes(alg)
        for _ in range(2):
            env.next_masked = True
            env.keccak_job(alg, rng.randbytes(rng.randrange(0, 3 * rate)), job % 16,
                           rng.randrange(1, 2 * rate), rng.randbytes(rng.randrange(12)),
                           rng.randbytes(rng.randrange(40)))
            job += 1
        await env.drain()
    for bits in (128, 256):
        for klen in (1, 16, 32, 33, 64, rng.randrange(1, 65)):
            env.next_masked = True
            env.kmac_job(bits, rng.randbytes(klen), rng.randbytes(rng.randrange(600)),
                         job % 16, rng.choice((16, 32, 64)), rng.randbytes(rng.randrange(20)))
            job += 1
        await env.drain()
    env.log.info("masked: %d jobs, %d output words, %d seed words, %d N-cycle waits", job,
                 env.sb.words, env.seeds.sent, env.seeds.wait_cycles)
    if env.seeds.sent < 2 * 26:
        env.loop.error(f"only {env.seeds.sent} seed words taken: no reseed was exercised")

    # A repeated seed word is counted once.
    reps = env.seeds.rep_pulses
    env.seeds.repeat_once()
    env.next_masked = True
    env.keccak_job("sha3_256", rng.randbytes(4 * 136 * 3), job % 16)
    job += 1
    await env.drain()
    if env.seeds.rep_pulses != reps + 1:
        env.loop.error(f"repeated seed word: {env.seeds.rep_pulses - reps} seed_rep_o pulses, "
                       f"expected 1")

    # Starvation: with no seed words a masked job that needs a reseed does not finish; it
    # finishes once entropy returns.
    env.seeds.starve = True
    out_before = env.sb.words
    env.next_masked = True
    env.keccak_job("shake256", rng.randbytes(136 * 12), job % 16, 64)
    job += 1
    await env.loop.cycles(3000)
    if env.sb.words != out_before:
        env.loop.error("a masked job produced output while the PRNG had no seed")
    if not int(dut.seed_req_o.value):
        env.loop.error("seed_req_o low while a reseed is due")
    env.seeds.starve = False
    await env.drain()
    env.finish()
