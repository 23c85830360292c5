"""HMAC and KMAC one-shot jobs against Python's hmac module and pycryptodome (the interface
contract, "Key use in the cluster" and "HMAC in the controller"): every SHA-2 HMAC with keys of
0 to 64 bytes and messages around the block and length-field boundaries, truncated outputs,
SHA-224/256 pairs on both lanes in lockstep; KMAC128/256 and KMACXOF with customization
strings, outputs beyond one rate block; mixed with HASH jobs. Per MAC job the key port sees one
ACQUIRE, one FETCH per key prefix (two for HMAC: ipad and opad; one for KMAC) and one RELEASE
after the last output DIGEST; no lane holds a slot at the end. Runs with the HMAC and KMAC
functions in the build (make full)."""

import cocotb

from cluster_codes import KEY_REQ_ACQUIRE, KEY_REQ_FETCH, KEY_REQ_RELEASE
from cluster_env import ClusterEnv
from cluster_job import FEAT_HMAC, FEAT_KMAC
from hce_codes import FLAG_FIRST, FLAG_LAST, FLAG_XOF, OP_HMAC, OP_KMAC

HMAC_ALGS = ("sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256")
KEY_LENS = (0, 1, 7, 8, 9, 16, 31, 32, 33, 48, 63, 64)


def check_key_use(env, jobs):
    ks = env.keys
    for job in jobs:
        if not job.mac or job.status is None:
            continue
        # The lane's next job may be accepted (and send its ACQUIRE) before this job's STATUS
        # word leaves the output register.
        reqs = [e[1] for e in ks.log if e[2] == job.lane and
                job.accept_cycle <= e[0] <= job.status_cycle]
        if KEY_REQ_ACQUIRE in reqs[1:]:
            reqs = reqs[:reqs.index(KEY_REQ_ACQUIRE, 1)]
        fetches = 2 if job.op == OP_HMAC else 1
        exp = [KEY_REQ_ACQUIRE] + [KEY_REQ_FETCH] * fetches + [KEY_REQ_RELEASE]
        if reqs != exp:
            env.loop.error(f"{job.label}: key requests {reqs}, expected {exp}")
    if ks.holders():
        env.loop.error(f"lanes {ks.holders()} still hold a key slot")


@cocotb.test()
async def test_cluster_mac(dut):
    env = ClusterEnv(dut, seed=3301, watchdog_cycles=3_000_000, probe=True)
    await env.start()
    feats = int(dut.features_o.value)
    if not feats & FEAT_HMAC or not feats & FEAT_KMAC:
        env.loop.fatal("build without HMAC and KMAC: run make full")
    rng = env.rng
    ks = env.keys
    keys = {}
    for slot, klen in enumerate(KEY_LENS):
        keys[slot] = rng.randbytes(klen)
        ks.load(slot, keys[slot])
    mk = env.make_job

    def hmac_job(alg, length, slot, out_len=None, **kw):
        return mk(alg, length, out_len=out_len, op=OP_HMAC, key=keys[slot], key_slot=slot,
                  label=f"HMAC {alg} len {length} key {len(keys[slot])} out {out_len}", **kw)

    def kmac_job(alg, length, slot, out_len=None, s=b"", xof=False):
        flags = FLAG_FIRST | FLAG_LAST | (FLAG_XOF if xof else 0)
        return mk(alg, length, out_len=out_len, op=OP_KMAC, key=keys[slot], key_slot=slot,
                  s=s, flags=flags, label=f"KMAC{'XOF' if xof else ''} {alg} len {length} key "
                  f"{len(keys[slot])} S {len(s)} out {out_len}")

    # Every HMAC algorithm with every key length, message lengths around the boundaries.
    jobs = []
    for i, alg in enumerate(HMAC_ALGS):
        bsz = 64 if alg in ("sha224", "sha256") else 128
        field = 8 if bsz == 64 else 16
        lens = (0, 1, bsz - field - 1, bsz - field, bsz - 1, bsz, bsz + 1, 2 * bsz + 3, 700)
        for j, slot in enumerate(range(len(KEY_LENS))):
            jobs.append(hmac_job(alg, lens[(i + j) % len(lens)], slot))
    await env.run(jobs, what="HMAC algorithms and key lengths")
    check_key_use(env, jobs)

    # Truncated outputs and SHA-224/256 pairs on both lanes (lockstep, unequal lengths).
    jobs = []
    for i in range(24):
        alg = ("sha256", "sha224")[i % 2]
        jobs.append(hmac_job(alg, rng.randrange(600), rng.randrange(len(KEY_LENS)),
                             out_len=rng.choice((None, 1, 16, 20))))
    await env.run(jobs, what="HMAC SHA-224/256 pairs")
    check_key_use(env, jobs)
    lanes = {job.lane for job in jobs}
    if lanes != {0, 1}:
        env.loop.error(f"HMAC SHA-256 jobs ran on lanes {sorted(lanes)} only")

    # KMAC and KMACXOF: customization strings, key lengths, outputs beyond a rate block.
    jobs = []
    for i in range(20):
        alg = ("cshake128", "cshake256")[i % 2]
        s = rng.randbytes((0, 1, 5, 40, 200)[i % 5])
        out_len = (None, 1, 32, 64, 200, 500)[i % 6]
        jobs.append(kmac_job(alg, rng.randrange(500), i % len(KEY_LENS), out_len, s,
                             xof=i % 3 == 2))
    await env.run(jobs, what="KMAC and KMACXOF")
    check_key_use(env, jobs)

    # Random mix with HASH jobs.
    jobs = []
    for i in range(30):
        kind = rng.randrange(4)
        if kind == 0:
            jobs.append(hmac_job(rng.choice(HMAC_ALGS), rng.randrange(400),
                                 rng.randrange(len(KEY_LENS))))
        elif kind == 1:
            jobs.append(kmac_job(rng.choice(("cshake128", "cshake256")), rng.randrange(400),
                                 rng.randrange(len(KEY_LENS)), rng.choice((None, 48, 300)),
                                 rng.randbytes(rng.randrange(20)), xof=rng.random() < 0.3))
        else:
            jobs.append(mk(rng.choice(("sha256", "sha224", "sha512", "sha3_256")),
                           rng.randrange(500)))
    await env.run(jobs, what="MAC and HASH mix")
    check_key_use(env, jobs)
    env.summary("mac")
    env.finish()
