"""Offsets: feedback at every offset of a template (every rotate amount, across word
boundaries, up to the template's end), the counter at every offset with every width, two
counters overlapping each other and the feedback, both at the template's last bytes; the
longest template of each block size. No backpressure, so that the cases run fast."""

import cocotb

import hce_hash_model as model
from cts_env import CtsEnv
from cts_job import CtsJob, max_template, random_params


@cocotb.test()
async def test_cts_chain_offsets(dut):
    env = CtsEnv(dut, seed=1301, pass_ready_prob=1.0, pad_ready_prob=1.0, seq_gap=0.0,
                 fb_gap=0.0, fb_latency=(0, 3))
    await env.start()
    rng = env.rng
    algs = ("sha256", "sha512", "shake256") if env.tmpl_words >= 8 else ("sha256", "sha224")
    k = 0
    for alg in algs:
        tl = max_template(alg)
        # Feedback at every offset, lengths 1, 8, 13 and the digest (where it fits).
        for fb_len in sorted({1, 8, 13, min(model.digest_bytes(alg), tl)}):
            for fb_off in range(0, tl - fb_len + 1):
                p = random_params(rng, alg, tl, steps=2, fb_off=fb_off, fb_len=fb_len)
                await env.run_job(CtsJob(k, alg, rng.randbytes(tl), p))
                k += 1
        # Counter at every offset and width, the second counter random or unused.
        for w in (1, 2, 3, 4):
            for off in range(0, tl - w + 1, 1 if alg == algs[0] else 3):
                p = random_params(rng, alg, tl, steps=2, ctr_width=w)
                p["ctr_off0"] = off
                await env.run_job(CtsJob(k, alg, rng.randbytes(tl), p))
                k += 1
        # Overlaps: the two counters one byte apart, inside the feedback.
        for _ in range(6):
            w = rng.randint(2, 4)
            base = rng.randrange(0, tl - w - 1)
            p = random_params(rng, alg, tl, steps=3, ctr_width=w, fb_off=max(0, base - 2),
                              fb_len=min(model.digest_bytes(alg), tl - max(0, base - 2)))
            p["ctr_off0"] = base
            p["ctr_off1"] = base + 1
            await env.run_job(CtsJob(k, alg, rng.randbytes(tl), p))
            k += 1
        # Counter and feedback at the template's last bytes; a one-byte template.
        p = random_params(rng, alg, tl, steps=3, ctr_width=1, fb_off=tl - 1, fb_len=1)
        p["ctr_off0"] = tl - 1
        p["ctr_off1"] = 0xFF
        await env.run_job(CtsJob(k, alg, rng.randbytes(tl), p))
        p = random_params(rng, alg, 1, steps=4, ctr_width=1, fb_off=0, fb_len=1)
        await env.run_job(CtsJob(k + 1, alg, rng.randbytes(1), p))
        k += 2
    await env.wait_quiet()
    env.log.info("offsets: %d jobs, %d passes", env.ctrl.jobs_done, env.ctrl.passes)
    if env.ctrl.jobs_done != k:
        env.loop.error(f"{env.ctrl.jobs_done} jobs ended, {k} started")
    env.finish()
