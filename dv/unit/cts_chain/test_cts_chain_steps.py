"""Step counts: 1 (one pass, no feedback), 2 and the maximum of 255 for SHA-256, SHA-512 and
SHAKE256, with the counter wrapping at its width (ctr_start near 2^(8 width) - 1, and widths
1 and 2 that wrap inside 255 steps), under random backpressure."""

import cocotb

from cts_env import CtsEnv
from cts_job import CtsJob, max_template, random_params


@cocotb.test()
async def test_cts_chain_steps(dut):
    env = CtsEnv(dut, seed=1401, fb_latency=(0, 6))
    await env.start()
    rng = env.rng
    algs = ("sha256", "sha512", "shake256") if env.tmpl_words >= 8 else ("sha256", "sha224")
    k = 0
    for alg in algs:
        for steps in (1, 2, 255):
            tl = rng.randint(1, max_template(alg))
            w = rng.randint(1, min(4, tl))
            p = random_params(rng, alg, tl, steps=steps, ctr_width=w)
            if steps == 255 and w <= 2:
                p["ctr_start"] = (1 << (8 * w)) - rng.randint(1, 100)
            await env.run_job(CtsJob(k, alg, rng.randbytes(tl), p))
            k += 1
    await env.wait_quiet()
    env.log.info("steps: %d jobs, %d passes", env.ctrl.jobs_done, env.ctrl.passes)
    if env.ctrl.jobs_done != k:
        env.loop.error(f"{env.ctrl.jobs_done} jobs ended, {k} started")
    env.finish()
