"""HMAC and KMAC session parts (the interface contract, "Descriptor rules" for HMAC and KMAC
and "Key use in the cluster"): a message split into chunks (empty ones included) runs as a
FIRST part (the ipad block or the KMAC prefixes), update parts and a LAST part (the HMAC outer
pass, the KMAC right_encode(L)); KMACXOF continues with SQUEEZE parts. Every part sends
ACQUIRE; the context carries the key slot and the answer's generation and every restore checks
them, so a key reloaded between two parts ends the next part CTX_INVALID (detail = context
slot) without output, also for a resident part (ctx_resident, compared with the kept context).
Expected values: the whole message through hmac / pycryptodome
(mac_ref); the KMACXOF parts are consecutive slices of one output stream. Runs with the HMAC
and KMAC functions in the build (make full)."""

import cocotb
import hce_hash_model as model

from cluster_env import ClusterEnv
from cluster_job import FEAT_HMAC, FEAT_KMAC, ClusterJob
from hce_codes import (CTX_OP_READ, FLAG_FIRST, FLAG_LAST, FLAG_SQUEEZE, FLAG_XOF, OP_HMAC,
                       OP_KMAC, ST_CTX_INVALID)
from mac_ref import kmac_model, mac_digest


def mac_parts(op, alg, key, slot, key_slot, chunks, out_len, s=b"", xof=False, sqz_lens=(),
              lane=None, label=None, resident=False):
    full = b"".join(chunks)
    xf = FLAG_XOF if xof else 0
    if op == OP_HMAC:
        total = out_len
        stream = mac_digest(op, alg, key, full, out_len)
    else:
        total = out_len + sum(sqz_lens)
        stream = kmac_model(alg, key, full, total, s, xof) if xof else \
            mac_digest(op, alg, key, full, out_len, s)
    tag = label or f"{'HMAC' if op == OP_HMAC else 'KMAC'} session {alg} slot {slot} " \
        f"chunks {[len(c) for c in chunks]}"
    parts = []
    prev = None
    for i, chunk in enumerate(chunks):
        first = i == 0
        last = i == len(chunks) - 1
        flags = (FLAG_FIRST if first else 0) | (FLAG_LAST if last else 0) | xf
        job = ClusterJob(alg, chunk, out_len if last else 0, s=s if first else b"", op=op,
                         flags=flags, expected=stream[:out_len] if last else b"", slot=slot,
                         key=key, key_slot=key_slot, after=prev,
                         resident=int(resident and not first),
                         label=f"{tag} part {i}{' last' if last else ''}")
        job.force_lane = lane
        parts.append(job)
        prev = job
    rate = model.rate_bytes(alg) if op == OP_KMAC else 0
    pos = out_len
    for k, ln in enumerate(sqz_lens):
        job = ClusterJob(alg, b"", ln, op=op, flags=FLAG_SQUEEZE | xf,
                         expected=stream[pos:pos + ln], first_chunk=rate - pos % rate,
                         slot=slot, key=key, key_slot=key_slot, after=prev,
                         resident=int(resident), label=f"{tag} squeeze {k} at {pos}")
        job.force_lane = lane
        parts.append(job)
        prev = job
        pos += ln
    return parts


@cocotb.test()
async def test_cluster_mac_session(dut):
    env = ClusterEnv(dut, seed=3607, watchdog_cycles=4_000_000)
    await env.start()
    feats = int(dut.features_o.value)
    if not feats & FEAT_HMAC or not feats & FEAT_KMAC:
        env.loop.fatal("build without HMAC and KMAC: run make full")
    rng = env.rng
    ks = env.keys
    keys = []
    for slot in range(8):
        keys.append(rng.randbytes(rng.choice((0, 5, 16, 32, 40, 64))))
        ks.load(slot, keys[slot])

    def chunks(n):
        return [rng.randbytes(rng.choice((0, 1, 63, 64, 65, rng.randrange(300))))
                for _ in range(n)]

    # HMAC sessions of every SHA-2 algorithm, 2 to 4 parts; SHA-224/256 on both lanes.
    jobs = []
    for i, alg in enumerate(("sha256", "sha224", "sha512", "sha384", "sha512_256", "sha256")):
        out = rng.choice((None, 16)) or model.digest_bytes(alg)
        jobs += mac_parts(OP_HMAC, alg, keys[i], slot=i, key_slot=i, chunks=chunks(2 + i % 3),
                          out_len=min(out, model.digest_bytes(alg)),
                          lane=(i % 2 if alg in ("sha256", "sha224") else None))
    await env.run(jobs, what="HMAC sessions")

    # KMAC and KMACXOF sessions, with squeeze parts for KMACXOF.
    jobs = []
    for i, alg in enumerate(("cshake128", "cshake256", "cshake128", "cshake256")):
        xof = i >= 2
        jobs += mac_parts(OP_KMAC, alg, keys[4 + i], slot=10 + i, key_slot=4 + i,
                          chunks=chunks(2 + i % 2), out_len=rng.choice((32, 100, 200)),
                          s=rng.randbytes(rng.randrange(30)), xof=xof,
                          sqz_lens=(rng.randrange(1, 300), rng.randrange(1, 200)) if xof else ())
    await env.run(jobs, what="KMAC sessions")

    # A key reloaded between two parts: the next part's restore sees another generation.
    for i, (op, alg) in enumerate(((OP_HMAC, "sha256"), (OP_HMAC, "sha512"),
                                   (OP_KMAC, "cshake128"))):
        slot = 20 + i
        parts = mac_parts(op, alg, keys[i], slot=slot, key_slot=i, chunks=chunks(3),
                          out_len=32)
        await env.run(parts[:1], what=f"{parts[0].label} before the reload")
        ks.load(i, keys[i])  # same bytes, new generation
        parts[1].after = None
        parts[1].exp_status = ST_CTX_INVALID
        parts[1].exp_detail = slot
        await env.run([parts[1]], what=f"{parts[1].label} after the reload")
    # Resident parts (ctx_resident): the lane continues the context it kept, no restore; the
    # kept key slot and generation must match the answer's, so a reload between two resident
    # parts ends the next one CTX_INVALID.
    # One session at a time: the lane keeps only its last context.
    jobs = []
    for i, (op, alg) in enumerate(((OP_HMAC, "sha256"), (OP_HMAC, "sha384"),
                                   (OP_KMAC, "cshake256"))):
        sess = mac_parts(op, alg, keys[i], slot=30 + i, key_slot=i, chunks=chunks(3),
                         out_len=32, lane=0, resident=True,
                         xof=op == OP_KMAC, sqz_lens=(50,) if op == OP_KMAC else ())
        await env.run(sess, what=f"resident {sess[0].label}")
        jobs += sess[1:]
    for job in jobs:
        reads = [e for e in env.ctx.log if job.accept_cycle <= e[0] <= job.status_cycle and
                 e[1] == CTX_OP_READ and e[2] == job.slot]
        if job.resident and reads:
            env.loop.error(f"{job.label}: resident part read {len(reads)} context words")
    parts = mac_parts(OP_HMAC, "sha256", keys[1], slot=40, key_slot=1, chunks=chunks(3),
                      out_len=32, lane=0, resident=True)
    await env.run(parts[:1], what="resident HMAC before the reload")
    ks.load(1, keys[1])
    parts[1].after = None
    parts[1].exp_status = ST_CTX_INVALID
    parts[1].exp_detail = 40
    await env.run([parts[1]], what="resident HMAC after the reload")
    env.summary("mac sessions")
    env.finish()
