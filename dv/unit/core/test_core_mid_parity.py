"""Midstate store parity: a flip injected on a midstate restore write (mid_inj_i) is reported
on mid_bad_o / mid_multi_o / mid_grp_o / mid_word_o for the job lane that owns the half, a flip
into the half that a SHA-224/256 write does not store is lost (fired, nothing reported), and a
clean restore clears the report. A CORE_INIT with mid from a flipped store carries the stored
parity into the state bank: the step's first read of that lane reports par_err_o (the path that
catches an upset after the cluster's check). A clean restore then runs passes whose digests
match hashlib. Keccak: a double flip names both groups and multi; CORE_CLEAR of a SHA-224/256
half clears that lane's report."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv
from hce_codes import ALG_CODE, CORE_INIT
from ref_digest import library_digest

M32 = (1 << 32) - 1


def report(env, lane):
    d = env.dut
    return (int(d.mid_bad_o.value) >> lane & 1, int(d.mid_multi_o.value) >> lane & 1,
            int(d.mid_grp_o.value) >> (2 * lane) & 3, int(d.mid_word_o.value) >> (5 * lane) & 31)


def expect_report(env, what, lane, want):
    def check(_cycle):
        got = report(env, lane)
        if got != want:
            env.loop.error(f"{what}: lane {lane} midstate report (bad, multi, groups, word) "
                           f"{got}, expected {want}")
    env.seq.add(("delay", 3))
    env.seq.add(("call", check))


def restore(env, words, mask, flip=None):
    """Midstate restore of words (with st_wr_mid_i) under mask; flip = (idx, dbl, bit)."""
    for i, w in enumerate(words):
        if flip is not None and flip[0] == i:
            env.seq.add(("st_wr_mid_inj", i, mask, w, flip[1], flip[2]))
        else:
            env.seq.add(("st_wr", i, mask, w, 1))


def sha2_words(alg, prefix, lane, rng):
    # chaining value after the prefix's whole blocks (sha2_states pads: entry k is after block
    # k - 1)
    h = model.sha2_states(alg, prefix)[len(prefix) // model.block_bytes(alg)]
    if model.sha2_word_bits(alg) == 32:
        return [(x << 32 * lane) | rng.getrandbits(32) << 32 * (1 - lane) for x in h]
    return h


async def flipped_pass(env, alg, mask, blocks, what):
    """CORE_INIT with mid from a flipped store, the step's blocks: a par_err_o report."""
    env.par.allow = True
    start = len(env.par.events)
    env.init(alg, mask, 1)
    for blk in blocks:
        env.block(alg, blk)
    env.seq.add(("wait_idle",))
    await env.drain(what=what)
    await env.loop.cycles(10)
    events = env.par.events[start:]
    env.clear()
    env.seq.add(("wait_idle",))
    await env.drain()
    await env.loop.cycles(5)
    env.par.allow = False
    if not events:
        env.loop.error(f"{what}: no par_err_o from the bank after CORE_INIT with mid from a "
                       f"flipped midstate")
    return events


@cocotb.test()
async def test_core_mid_parity(dut):
    env = CoreEnv(dut, seed=1717)
    await env.start()
    rng = env.rng
    job = 0

    # SHA-512: single flip in word 5, bit 40 (upper half).
    prefix = rng.randbytes(128)
    words = sha2_words("sha512", prefix, 0, rng)
    env.init("sha512", 0b01)
    env.seq.add(("wait_idle",))
    restore(env, words, 0b11, (5, 0, 40))
    expect_report(env, "SHA-512 single flip", 0, (1, 0, 0b10, 5))
    expect_report(env, "SHA-512 single flip", 1, (0, 0, 0, 0))
    await env.drain()
    msg = rng.randbytes(50)
    blocks = [{0: b} for b in model.sha2_pad("sha512", prefix + msg)[1:]]
    ev = await flipped_pass(env, "sha512", 0b01, blocks, "SHA-512 flipped midstate")
    if ev and any(err & 0b10 for _, err, _ in ev):
        env.loop.error(f"SHA-512 flipped midstate: a report names lane 1 ({ev[:3]})")
    # a clean restore clears the report; passes from it are correct
    env.init("sha512", 0b01)
    env.seq.add(("wait_idle",))
    restore(env, words, 0b11)
    expect_report(env, "SHA-512 clean restore", 0, (0, 0, 0, 0))
    for _ in range(2):
        msg = rng.randbytes(rng.randrange(200))
        env.init("sha512", 0b01, 1)
        for b in model.sha2_pad("sha512", prefix + msg)[1:]:
            env.block("sha512", {0: b})
        exp = library_digest("sha512", prefix + msg, 64)
        env.squeeze("SHA-512 pass after a clean restore", job, 0, "sha512", 0, 64, True, exp)
        job += 1
    await env.drain()
    env.clear()
    env.seq.add(("wait_idle",))
    await env.drain()

    # SHA-256, lane 1: a flip in its half is reported for lane 1 only; a flip into half 0 of a
    # lane-1 write is lost.
    prefix = rng.randbytes(64)
    words = sha2_words("sha256", prefix, 1, rng)
    env.init("sha256", 0b10)
    env.seq.add(("wait_idle",))
    restore(env, words, 0b10, (3, 0, 8))
    expect_report(env, "SHA-256 lane 1, flip into half 0", 1, (0, 0, 0, 0))
    expect_report(env, "SHA-256 lane 1, flip into half 0", 0, (0, 0, 0, 0))
    restore(env, words, 0b10, (6, 0, 45))
    expect_report(env, "SHA-256 lane 1, flip into half 1", 1, (1, 0, 0b10, 6))
    expect_report(env, "SHA-256 lane 1, flip into half 1", 0, (0, 0, 0, 0))
    await env.drain()
    msg = rng.randbytes(30)
    blocks = [{1: b} for b in model.sha2_pad("sha256", prefix + msg)[1:]]
    ev = await flipped_pass(env, "sha256", 0b10, blocks, "SHA-256 lane 1 flipped midstate")
    if ev and any(err & 0b01 for _, err, _ in ev):
        env.loop.error(f"SHA-256 lane 1 flipped midstate: a report names lane 0 ({ev[:3]})")
    # flipped_pass ended with CORE_CLEAR of both halves: the report is clear
    expect_report(env, "SHA-256 after CORE_CLEAR", 1, (0, 0, 0, 0))
    await env.drain()

    # SHAKE256: double flip in word 20 (Keccak only): both groups, multi.
    rate = model.RATE_BYTES["shake256"]
    prefix = rng.randbytes(rate)
    state = model.keccak_absorb([0] * 25, [prefix])
    env.seq.add(("cmd", CORE_INIT, 0b01, ALG_CODE["shake256"], 0))
    env.seq.add(("wait_idle",))
    restore(env, state, 0b11, (20, 1, 11))
    expect_report(env, "SHAKE256 double flip", 0, (1, 1, 0b11, 20))
    await env.drain()
    msg = rng.randbytes(40)
    blocks = [{0: b} for b in model.keccak_blocks("shake256", prefix + msg)[1:]]
    ev = await flipped_pass(env, "shake256", 0b01, blocks, "SHAKE256 flipped midstate")
    if ev and not any(grp == 0b11 for _, _, grp in ev):
        env.loop.error(f"SHAKE256 double flip: no bank report names both groups ({ev[:3]})")
    env.seq.add(("cmd", CORE_INIT, 0b01, ALG_CODE["shake256"], 0))
    env.seq.add(("wait_idle",))
    restore(env, state, 0b11)
    expect_report(env, "SHAKE256 clean restore", 0, (0, 0, 0, 0))
    msg = rng.randbytes(200)
    env.seq.add(("cmd", CORE_INIT, 0b01, ALG_CODE["shake256"], 1))
    for b in model.keccak_blocks("shake256", prefix + msg)[1:]:
        env.block("shake256", {0: b})
    exp = library_digest("shake256", prefix + msg, 64)
    env.squeeze("SHAKE256 pass after a clean restore", job, 0, "shake256", 0, 64, True, exp)
    job += 1
    await env.drain()
    env.log.info("midstate parity: %d clean passes", job)
    env.finish()
