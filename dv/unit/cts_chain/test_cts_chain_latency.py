"""Latency with every ready high and no feedback delay (one job: a fixed delay): the first
message word of a pass is offered in the cycle after the controller takes the pass, then one
word per cycle; the next pass is offered while the previous pass's feedback is still due, its
words before the first feedback word go at once, and that word (or the last word) is offered
in the cycle after the last feedback word. Every word is checked to come in the earliest cycle
these rules allow, and both the overlap (words sent while feedback is due) and the hold are
checked to occur (SHA-512 and SHAKE256, one SHA-512 chain with the feedback from word 3 on).
SHA-256 chains (the chains target of the requirements) take the direct feedback: pass 0's words
come as above, and every later pass, which has no message, is offered two cycles after the
previous pass's take (the counter step), so a pass can be taken every second cycle."""

import cocotb

from cts_env import CtsEnv
from cts_job import CtsJob, max_template, random_params


@cocotb.test()
async def test_cts_chain_latency(dut):
    env = CtsEnv(dut, seed=1701, pass_ready_prob=1.0, pad_ready_prob=1.0, seq_gap=0.0,
                 fb_gap=0.0, fb_latency=(0, 0))
    await env.start()
    rng = env.rng
    algs = ("sha256", "sha512", "shake256") if env.tmpl_words >= 21 else ("sha256",)
    for k, alg in enumerate(algs):
        tl = max_template(alg)
        await env.run_job(CtsJob(k, alg, rng.randbytes(tl),
                                 random_params(rng, alg, tl, steps=15)))
    # Feedback from word 3 on (the hash-based-signature layout: a prefix before the chain
    # value) 12 cycles after the message: words 0..2 of the next pass go while it is due.
    if env.tmpl_words >= 21:
        env.ctrl.fb_latency = (12, 12)
        tl = max_template("sha512")
        await env.run_job(CtsJob(len(algs), "sha512", rng.randbytes(tl),
                                 random_params(rng, "sha512", tl, steps=15, fb_off=24,
                                               fb_len=16)))
    await env.wait_quiet()
    c = env.ctrl
    slack = sorted(set(c.lat_slack))
    env.log.info("latency: cycles beyond the earliest per word %s over %d words; %d words "
                 "held for feedback, %d sent while feedback was due", slack, len(c.lat_slack),
                 c.held_words, c.early_words)
    if slack != [0]:
        env.loop.error(f"message words later than the earliest cycle: {slack}")
    gaps = sorted(set(c.direct_gaps))
    env.log.info("direct passes: %d patches, take-to-take gaps %s", c.patches, gaps)
    if gaps != [2]:
        env.loop.error(f"bb_patch passes not taken every second cycle: gaps {gaps}")
    if env.tmpl_words >= 21 and (c.held_words == 0 or c.early_words == 0):
        env.loop.error(f"held {c.held_words} and early {c.early_words} words: the overlap "
                       "was not exercised")
    env.finish()
