"""Job items and parameter plans of the SAMPLE tests (programming page, "SAMPLE jobs").

A SAMPLE item is an HceJobItem with op SAMPLE, alg SHAKE128 or SHAKE256, the seed as its
message, out_len = N x coefficient bytes and the sampling parameters as the descriptor's bytes
48-63. The model (hce_tlm.predict_sample, hce_sample_model) gives the coefficients."""

from __future__ import annotations

import random
from typing import Optional

import hce_sample_model as sm
import hce_tlm as tlm
from hce_job_item import HceJobItem

# The standards' parameter sets: (alg, g, w, q, coefficient bytes, map, seed bytes)
ML_KEM_SAMPLE_NTT = ("shake128", 12, 12, sm.ML_KEM_Q, 2, sm.MAP_NONE, 34)
ML_DSA_REJ_NTT = ("shake128", 24, 23, sm.ML_DSA_Q, 4, sm.MAP_NONE, 34)
ML_DSA_ETA2 = ("shake256", 4, 4, 15, 4, sm.MAP_ETA2, 66)
ML_DSA_ETA4 = ("shake256", 4, 4, 9, 4, sm.MAP_ETA4, 66)
STANDARD_SETS = (ML_KEM_SAMPLE_NTT, ML_DSA_REJ_NTT, ML_DSA_ETA2, ML_DSA_ETA4)


async def require_sample(env) -> None:
    """The SAMPLE tests need FEATURE bit 16; without it the test fails here (and the queue
    manager's DESC_INVALID completions fail it again, record by record)."""
    feat = await env.csr.read(tlm.REG_FEATURE)
    if not (feat >> tlm.FEAT_SAMPLE) & 1:
        env.sb.error(f"FEATURE 0x{feat:08x}: bit {tlm.FEAT_SAMPLE} (SAMPLE) clear")
    env.model.sample_built = bool((feat >> tlm.FEAT_SAMPLE) & 1)
    env.model.unsupported_ops = tuple(o for o in env.model.unsupported_ops
                                      if o != tlm.OP_SAMPLE)


def sample_item(queue: int, alg: str, seed: bytes, g: int, w: int, q: int, n: int, cb: int,
                cmap: int = sm.MAP_NONE, rng: Optional[random.Random] = None,
                name: str = "") -> HceJobItem:
    it = HceJobItem(name or f"sample_{alg}_g{g}w{w}q{q}n{n}x{cb}")
    it.queue = queue
    it.alg = alg
    it.op = tlm.OP_SAMPLE
    it.msg = seed
    it.out_len = n * cb
    sp = tlm.HceSampleParams(coef_count=n, group_bits=g, width_bits=w, modulus=q,
                             coef_bytes=cb, coef_map=cmap)
    it.desc_overrides = {"params": sp.pack()}
    it.sample_params = sp
    if rng is not None:
        it.src_offset = rng.choice((0, rng.randrange(64)))
        it.dst_offset = rng.choice((0, rng.randrange(64)))
        it.irq = rng.random() < 0.7
    return it


def standard_item(queue: int, sset, rng: random.Random, n: int = 256) -> HceJobItem:
    alg, g, w, q, cb, cmap, seed_len = sset
    return sample_item(queue, alg, rng.randbytes(seed_len), g, w, q, n, cb, cmap, rng)


def random_sample_item(queue: int, rng: random.Random, max_n: int = sm.COEF_MAX) -> HceJobItem:
    """A standard set half of the time, else random parameters with w and q near their edges
    (w = g, q = 2^w, small q kept short) and N anywhere in 1..max_n."""
    if rng.random() < 0.5:
        return standard_item(queue, rng.choice(STANDARD_SETS), rng,
                             n=rng.choice((256, rng.randint(1, max_n))))
    g = rng.choice(sm.GROUP_BITS)
    w = rng.choice((g, g, rng.randint(1, g)))
    q = rng.choice((1 << w, rng.randint(max(1, (1 << w) // 2), 1 << w)))
    cb = 4 if q > (1 << 16) else rng.choice((2, 4))
    n = rng.choice((1, rng.randint(1, 64), rng.randint(1, max_n)))
    alg = rng.choice(("shake128", "shake256"))
    return sample_item(queue, alg, rng.randbytes(rng.randint(0, 80)), g, w, q, n, cb, rng=rng)


def check_prefix(env, item, before: bytes, what: str) -> int:
    """An ABORTED (or otherwise ended) SAMPLE job may have written only a prefix of its
    coefficients: every destination byte is the expected coefficient byte or still the byte
    placed there before the job, and the written bytes form a prefix. Returns its length."""
    exp = item.expect
    want = sm.sample_bytes(item.alg, item.msg, item.sample_params.group_bits,
                           item.sample_params.width_bits, item.sample_params.modulus,
                           item.sample_params.coef_count, item.sample_params.coef_bytes,
                           item.sample_params.coef_map)
    got = env.mem_agent.read(exp.dst_buf, len(want))
    written = 0
    while written < len(want) and got[written] == want[written]:
        written += 1
    tail = [i for i in range(written, len(want)) if got[i] != before[i]]
    if tail:
        i = tail[0]
        env.sb.error(f"{what}: destination byte {i} is 0x{got[i]:02x}, neither the coefficient "
                     f"byte 0x{want[i]:02x} of a written prefix ({written} bytes) nor the byte "
                     f"before the job 0x{before[i]:02x}")
    return written
