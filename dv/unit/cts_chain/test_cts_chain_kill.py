"""Kills: a job killed at a random cycle (while the template loads, with a pass offered,
during a message, while feedback words arrive, HMAC while waiting for the digest) drops
everything and is idle the next cycle; feedback words of the killed pass that still arrive are
taken; the next job (a template of another length, other offsets) runs correctly, so nothing
of the killed job's buffer or counter leaks into it."""

import cocotb

import hce_hash_model as model
from cts_env import CtsEnv
from cts_job import CtsJob, random_job
from hce_codes import OP_HMAC
from ref_digest import library_digest


@cocotb.test()
async def test_cts_chain_kill(dut):
    env = CtsEnv(dut, seed=1601)
    await env.start()
    rng = env.rng
    algs = ("sha256", "sha512", "shake256") if env.tmpl_words >= 8 else ("sha256", "sha224")
    k = 0
    done = 0
    for n in range(40):
        alg = rng.choice(algs)
        if rng.random() < 0.15 and not model.is_keccak(alg):
            job = CtsJob(k, alg, op=OP_HMAC,
                         digest=library_digest(alg, bytes([n]), model.digest_bytes(alg)))
        else:
            job = random_job(rng, k, alg, steps=rng.randint(2, 6))
        await env.run_job(job, kill_after=rng.choice((0, 1, 2, 3, rng.randint(4, 300))))
        k += 1
        # The next job runs clean.
        nxt = random_job(rng, k, rng.choice(algs), steps=rng.randint(1, 4))
        await env.run_job(nxt)
        k += 1
        done += 1
    await env.wait_quiet()
    env.log.info("kill: %d kills, %d jobs ended", k - done, env.ctrl.jobs_done)
    env.finish()
