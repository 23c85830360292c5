"""Latency with every ready high and no feedback delay: the first message word of a pass is
offered in the cycle after the controller takes the pass, and the next pass's first word two
cycles after the previous pass's last feedback word (the pass descriptor in between); one word
per cycle. SHA-256 chains (the chains target of the requirements) and SHA-512, SHAKE256."""

import cocotb

from cts_env import CtsEnv
from cts_job import CtsJob, max_template, random_params

TAKE_TO_WORD = 1  # cycles, pass take to its first message word (the word is on the port)
FB_TO_WORD = 2  # cycles, last feedback word to the next pass's first message word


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
    await env.wait_quiet()
    c = env.ctrl
    env.log.info("latency: pass take to first word %s cycles, last feedback word to next first "
                 "word %s cycles", sorted(set(c.lat_take_word)), sorted(set(c.lat_fb_word)))
    if set(c.lat_take_word) != {TAKE_TO_WORD}:
        env.loop.error(f"pass take to first word: {sorted(set(c.lat_take_word))} cycles, "
                       f"expected {TAKE_TO_WORD}")
    if set(c.lat_fb_word) != {FB_TO_WORD}:
        env.loop.error(f"last feedback word to next first word: {sorted(set(c.lat_fb_word))} "
                       f"cycles, expected {FB_TO_WORD}")
    env.finish()
