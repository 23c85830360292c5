"""HMAC outer message: for every SHA-2 algorithm (lane 1 buffer: SHA-224/256), the inner
digest arrives as feedback words and is streamed once as the outer pass's message (digest
bytes, last on the final word); no pass descriptor is offered; chain jobs in between."""

import cocotb

import hce_hash_model as model
from cts_env import CtsEnv
from cts_job import CtsJob, random_job
from hce_codes import OP_HMAC
from ref_digest import library_digest


@cocotb.test()
async def test_cts_chain_hmac(dut):
    env = CtsEnv(dut, seed=1501)
    await env.start()
    rng = env.rng
    algs = model.SHA2_ALGS if env.tmpl_words >= 8 else ("sha224", "sha256")
    k = 0
    for _ in range(4):
        for alg in algs:
            inner = library_digest(alg, rng.randbytes(rng.randrange(200)),
                                   model.digest_bytes(alg))
            await env.run_job(CtsJob(k, alg, op=OP_HMAC, digest=inner))
            k += 1
            if rng.random() < 0.3:
                await env.run_job(random_job(rng, k, rng.choice(("sha256", "sha224")),
                                             steps=2))
                k += 1
    await env.wait_quiet()
    env.log.info("hmac: %d jobs", env.ctrl.jobs_done)
    if env.ctrl.jobs_done != k:
        env.loop.error(f"{env.ctrl.jobs_done} jobs ended, {k} started")
    env.finish()
