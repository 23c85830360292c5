"""Latency with every ready high and no feedback delay: the first message word of a pass is
offered in the cycle after the controller takes the pass, then one word per cycle. Every CHAIN
job takes the direct feedback: pass 0's words come as above, and every later pass, which has no
message, is offered two cycles after the previous pass's take (the counter step), so a pass can
be taken every second cycle (SHA-256, SHA-512 and SHAKE256 chains of 15 steps with the longest
template, and a SHA-512 chain with the feedback from word 3 on). The HMAC outer message starts
in the second cycle after the last digest word."""

import cocotb

import hce_hash_model as model
from cts_env import CtsEnv
from cts_job import CtsJob, max_template, random_params
from hce_codes import OP_HMAC


@cocotb.test()
async def test_cts_chain_latency(dut):
    env = CtsEnv(dut, seed=1701, pass_ready_prob=1.0, pad_ready_prob=1.0, seq_gap=0.0,
                 fb_gap=0.0, fb_latency=(0, 0))
    await env.start()
    rng = env.rng
    algs = ("sha256", "sha512", "shake256") if env.tmpl_words >= 8 else ("sha256",)
    for k, alg in enumerate(algs):
        tl = max_template(alg)
        await env.run_job(CtsJob(k, alg, rng.randbytes(tl),
                                 random_params(rng, alg, tl, steps=15)))
    if env.tmpl_words >= 8:
        tl = max_template("sha512")
        await env.run_job(CtsJob(len(algs), "sha512", rng.randbytes(tl),
                                 random_params(rng, "sha512", tl, steps=15, fb_off=24,
                                               fb_len=16)))
    # The inner digest comes a few cycles after the start (the inner pass's DIGEST).
    env.ctrl.fb_latency = (3, 3)
    alg = "sha512" if env.tmpl_words >= 8 else "sha256"
    await env.run_job(CtsJob(len(algs) + 1, alg, op=OP_HMAC,
                             digest=rng.randbytes(model.digest_bytes(alg))))
    await env.wait_quiet()
    c = env.ctrl
    slack = sorted(set(c.lat_slack))
    env.log.info("latency: cycles beyond the earliest per word %s over %d words; %d HMAC "
                 "words after the digest", slack, len(c.lat_slack), c.held_words)
    if slack != [0]:
        env.loop.error(f"message words later than the earliest cycle: {slack}")
    gaps = sorted(set(c.direct_gaps))
    env.log.info("direct passes: %d patches, take-to-take gaps %s", c.patches, gaps)
    if gaps != [2]:
        env.loop.error(f"bb_patch passes not taken every second cycle: gaps {gaps}")
    if c.held_words == 0:
        env.loop.error("no HMAC message word measured against its digest")
    env.finish()
