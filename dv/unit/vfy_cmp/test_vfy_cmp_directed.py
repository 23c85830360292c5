"""Directed cases of the compare channel (doc/units/verify.rst, Compare unit): matched ends,
data mismatches at the first, a middle and the last DATA word, flag and word-kind mismatches,
ignored bytes (above nbytes, a spill header's core field), a non-OK STATUS of either run, and
the time-out of either run. Each job's words and STATUS word are checked against the model."""

import random
from dataclasses import replace

import cocotb

from vfy_env import (Env, Expect, KIND_DATA, KIND_FLAGS, KIND_TIMEOUT, OUT_DATA, ST_ABORTED,
                     ST_DATA_BUS, ST_DATA_ECC, ST_FAULT, ST_KEY_ZEROIZED, ST_OK, check_job,
                     copy_of, data_stream, model, status_word)


def flip(words, k, mask=1 << 3):
    out = list(words)
    out[k] = replace(out[k], data=out[k].data ^ mask)
    return out


@cocotb.test()
async def test_vfy_cmp_directed(dut):
    env = Env(dut, seed=21, gap=0.15, back=0.25)
    await env.start()
    rng = random.Random(5)
    jid = 0

    async def run(tag, prm, cpy, exp=None, **kw):
        nonlocal jid
        exp = exp or model(prm, cpy)
        got = await env.job(prm[0].job_id, prm, cpy, **kw)
        check_job(tag, exp, got, prm)
        dut._log.info("%s: %d words out, STATUS %#x detail %#x", tag, len(got) - 1,
                      got[-1].status, got[-1].detail)
        jid = (jid + 1) % 16
        return got

    def stream(n, **kw):
        return data_stream(rng, jid, n, **kw)

    # Matched: a 32-byte digest (one burst) and a long XOF output with a spill burst.
    p = stream(4)
    await run("digest matched", p, copy_of(rng, p))
    p = stream(70, last_bytes=3, spill_at=20)
    await run("XOF with spill matched", p, copy_of(rng, p))

    # Data mismatch at the first, a middle and the last word of a digest: nothing leaves.
    for k, tag in ((0, "first"), (2, "middle"), (3, "last")):
        p = stream(4)
        got = await run(f"digest mismatch at the {tag} word", p, flip(copy_of(rng, p), k))
        assert len(got) == 1, f"digest mismatch at the {tag} word: output written"
        assert got[-1].status == ST_FAULT and got[-1].detail == (KIND_DATA << 12) | k

    # Mismatch in the second burst of a long output: only the first burst may have left.
    p = data_stream(rng, jid, 40)
    k = next(i for i, w in enumerate(p) if w.burst_end) + 2
    if p[k].kind != OUT_DATA:
        k -= 1
    await run("XOF mismatch in a later burst", p, flip(copy_of(rng, p), k, 1 << 60))

    # A flip in a byte above nbytes of the last word is not a mismatch.
    p = stream(5, last_bytes=2)
    c = flip(copy_of(rng, p), 4, 1 << 40)
    await run("byte above nbytes ignored", p, c, Expect([(ST_OK, 0)], True, 5))

    # nbytes, burst_end and word kind (copy one word short).
    p = stream(6, last_bytes=5)
    c = copy_of(rng, p)
    c[5] = replace(c[5], nbytes=4)
    got = await run("nbytes mismatch", p, c)
    assert got[-1].detail == (KIND_FLAGS << 12) | 5
    p = stream(6)
    c = copy_of(rng, p)
    c[1] = replace(c[1], burst_end=1 - c[1].burst_end)
    await run("burst_end mismatch", p, c)
    p = stream(6)
    c = copy_of(rng, p)
    c = c[:5] + [c[6]]
    got = await run("copy one word short", p, c)
    assert got[-1].detail == (KIND_FLAGS << 12) | 5

    # A non-OK STATUS of either run ends the job with that run's status; the other run is
    # killed when its STATUS word has not arrived.
    full = stream(8)
    p = full[:2] + [status_word(jid, ST_KEY_ZEROIZED)]
    c = copy_of(rng, full)
    got = await run("primary key error, copy still running", p, c, cpy_stall=4)
    assert got[-1].status == ST_KEY_ZEROIZED
    assert env.cpy.killed == 1, "copy not killed once"
    p = stream(8)
    c = copy_of(rng, p)[:3] + [status_word(jid, ST_DATA_ECC, 0)]
    got = await run("copy ECC error, primary stalled", p, c, prm_stall=5)
    assert got[-1].status == ST_DATA_ECC
    assert env.prm.killed == 1, "primary not killed once"
    p = [status_word(jid, ST_DATA_BUS)]
    c = [status_word(jid, ST_DATA_BUS)]
    await run("poison on both runs", p, c)

    # Time-out of either run: ST_FAULT kind 2, the stalled run killed.
    p = stream(6)
    got = await run("copy stalls: time-out", p, copy_of(rng, p), tmo=40, cpy_stall=2,
                    exp=Expect([(ST_FAULT, (KIND_TIMEOUT << 12) | 2)], False, 0))
    assert env.cpy.killed == 1
    p = stream(6)
    got = await run("primary stalls: time-out", p, copy_of(rng, p), tmo=40, prm_stall=3,
                    exp=Expect([(ST_FAULT, (KIND_TIMEOUT << 12) | 3)], False, 0))
    assert env.prm.killed == 1
    assert len(env.faults) >= 8, f"fault reports: {len(env.faults)}"
    _ = ST_ABORTED
