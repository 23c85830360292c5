"""Random jobs through the compare channel (doc/units/verify.rst, Compare unit): 400 jobs back
to back with random lengths (1 to 70 DATA words, some with a spill burst), bursts of 1 to 16
words, gaps on both lanes, output back-pressure, the copy 0 to 12 cycles behind, and on about
half of the jobs one corruption of either run (data bit, nbytes, burst_end, a word short, a
non-OK STATUS early on either run). Every job's output and STATUS word is checked against the
model; the checker's properties hold on every cycle."""

import random
from dataclasses import replace

import cocotb

from vfy_env import (Env, OUT_DATA, ST_DATA_BUS, ST_DATA_ECC, ST_KEY_ZEROIZED, ST_FAULT,
                     check_job, copy_of, data_stream, model, status_word)

JOBS = 400


def corrupt(rng, prm, cpy):
    kinds = ["data", "data", "nbytes", "burst_end", "short", "err_prm", "err_cpy"]
    kind = rng.choice(kinds)
    data_idx = [i for i, w in enumerate(prm) if w.kind == OUT_DATA]
    k = rng.choice(data_idx)
    jid = prm[0].job_id
    if kind == "data":
        w = cpy[k]
        bit = rng.randrange(8 * w.nbytes) if not w.spill_hdr else rng.randrange(48)
        cpy[k] = replace(w, data=w.data ^ (1 << bit))
    elif kind == "nbytes":
        cpy[k] = replace(cpy[k], nbytes=(cpy[k].nbytes % 8) + 1)
    elif kind == "burst_end":
        cpy[k] = replace(cpy[k], burst_end=1 - cpy[k].burst_end)
    elif kind == "short":
        del cpy[k]
    elif kind == "err_prm":
        prm = prm[:k] + [status_word(jid, rng.choice([ST_DATA_BUS, ST_KEY_ZEROIZED]))]
    else:
        cpy = cpy[:k] + [status_word(jid, ST_DATA_ECC, rng.getrandbits(16))]
    return kind, prm, cpy


@cocotb.test()
async def test_vfy_cmp_random(dut):
    env = Env(dut, seed=77, gap=0.25, back=0.35)
    await env.start()
    rng = random.Random(1234)
    counts = {}
    for n in range(JOBS):
        jid = n % 16
        nw = rng.choice([1, 2, 4, 8, rng.randint(1, 70)])
        spill = rng.randrange(nw) if rng.random() < 0.15 else None
        prm = data_stream(rng, jid, nw, last_bytes=rng.randint(1, 8), spill_at=spill)
        cpy = copy_of(rng, prm, core=rng.randrange(4))
        kind = "none"
        if rng.random() < 0.5:
            kind, prm, cpy = corrupt(rng, prm, cpy)
        exp = model(prm, cpy)
        got = await env.job(jid, prm, cpy, tmo=0, copy_delay=rng.randint(0, 12))
        check_job(f"job {n} ({kind})", exp, got, prm)
        counts[kind] = counts.get(kind, 0) + 1
        if got[-1].status == ST_FAULT:
            counts["fault"] = counts.get("fault", 0) + 1
    dut._log.info("jobs by corruption: %s", counts)
    assert counts.get("fault", 0) > 50, "too few mismatches seen"
