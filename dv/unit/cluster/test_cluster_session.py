"""Multi-part sessions through the context store (behavioural store of ctx_store.py: random
ready, random in-order response delay). Every output byte and STATUS word is checked against
hashlib / pycryptodome and the model over the whole message; the context traffic of every
part against the contract (metadata with set_valid last and accepted before the STATUS word,
nothing written by a part that fails or saves nothing, nothing read by a resident part).
  - every algorithm, chunkings with zero-length chunks, partial blocks, whole blocks and
    chunks within a word of a block boundary, one to four update parts;
  - SHA-224/256 sessions on lane 1, two sessions interleaved on the two lanes;
  - cSHAKE with N and S in the first part only; SHAKE/cSHAKE LAST then SQUEEZE parts of
    random lengths, lengths that end exactly on a rate boundary (the next squeeze permutes
    first) and one-byte squeezes;
  - residency: later parts with ctx_resident on the same lane (no READ), SHA-256 pairs of
    resident sessions on both lanes, a resident lane-1 session beside one-shot jobs on lane 0,
    an XOF squeezed from the kept state;
  - restore failures: empty slot, another algorithm, a squeeze part on an absorb context, an
    update on a squeeze context, a squeeze-phase context with sqz_pos 0 or beyond the rate, a
    resident part naming another slot than the lane kept, a resident part after a SHA-224/256
    job on the other lane overwrote the kept Keccak context's upper halves (CTX_INVALID,
    detail = slot), an uncorrectable word in any of the metadata, count, state and
    partial-block words (CTX_ECC, slot invalidated);
  - random sessions mixed with one-shot jobs of every mode on random slots."""

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv
from hce_codes import (CTX_W_COUNT, CTX_W_META, CTX_W_PART, CTX_W_STATE, FLAG_LAST,
                       FLAG_SQUEEZE, ST_CTX_ECC, ST_CTX_INVALID, ST_OK)
from cluster_job import ClusterJob
from sessions import check_ctx_traffic, session_parts

ALGS = ["sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256", "sha3_224",
        "sha3_256", "sha3_384", "sha3_512", "shake128", "shake256", "cshake128", "cshake256"]


def chunkings(rng, alg):
    b = model.block_bytes(alg)
    return [
        [0, 0],
        [1, 0],
        [0, 5],
        [b, b],
        [b - 1, 1, b + 1],
        [3, 5, 8, b - 16, 0, 2 * b + 7],
        [rng.randrange(1, 3 * b) for _ in range(rng.randrange(2, 6))],
    ]


async def run_sessions(env, sessions, what):
    jobs = [j for sess in sessions for j in sess]
    await env.run(jobs, what=what)
    for j in jobs:
        if j.status is not None:
            check_ctx_traffic(env, j)


@cocotb.test()
async def test_cluster_session(dut):
    env = ClusterEnv(dut, seed=5150, watchdog_cycles=4_000_000)
    await env.start()
    rng = env.rng
    rb = rng.randbytes

    # Every algorithm, directed chunkings, one session at a time on lane 0.
    slot = 0
    for alg in ALGS:
        for sizes in chunkings(rng, alg):
            n = rb(rng.randrange(0, 40)) if alg.startswith("cshake") else b""
            s = rb(rng.randrange(0, 40)) if alg.startswith("cshake") else b""
            out = rng.choice([None, 1, 200]) if model.is_xof(alg) else None
            parts = session_parts(alg, [rb(x) for x in sizes], out, slot=slot % 64, n=n, s=s,
                                  lane=0)
            slot += 1
            await run_sessions(env, [parts], f"{alg} session {sizes}")
    env.summary("directed sessions")

    # SHA-224/256 on lane 1, then two sessions interleaved on the two lanes.
    for alg in ("sha224", "sha256"):
        parts = session_parts(alg, [rb(70), rb(0), rb(130)], slot=60, lane=1)
        await run_sessions(env, [parts], f"{alg} session on lane 1")
    for _ in range(4):
        a = session_parts("sha256", [rb(rng.randrange(200)) for _ in range(4)], slot=10)
        b = session_parts("sha224", [rb(rng.randrange(200)) for _ in range(3)], slot=11)
        await run_sessions(env, [a, b], "interleaved SHA-224/256 sessions")
    env.summary("dual-lane sessions")

    # XOF squeeze parts: random, rate-exact, one byte.
    for alg in ("shake128", "shake256", "cshake128", "cshake256"):
        r = model.rate_bytes(alg)
        n = rb(7) if alg.startswith("cshake") else b""
        for out, sqz in ((r, [r, 2 * r, 1]), (5, [r - 5, 1, 1, 3 * r + 2]),
                         (rng.randrange(1, 400), [rng.randrange(1, 400) for _ in range(3)])):
            parts = session_parts(alg, [rb(rng.randrange(300)), rb(rng.randrange(300))], out,
                                  sqz, slot=20, n=n, lane=0)
            await run_sessions(env, [parts], f"{alg} squeeze {out} {sqz}")
    env.summary("squeeze sessions")

    # Residency: later parts continue the kept state (no READ).
    for alg in ("sha256", "sha512", "sha3_256", "shake256", "cshake128", "sha224"):
        sizes = [rng.randrange(0, 300) for _ in range(4)]
        sqz = [rng.randrange(1, 300) for _ in range(2)] if model.is_xof(alg) else ()
        parts = session_parts(alg, [rb(x) for x in sizes], 77 if sqz else None, sqz, slot=30,
                              n=rb(3) if alg.startswith("cshake") else b"", lane=0,
                              resident=True)
        await run_sessions(env, [parts], f"resident {alg} session")
    for _ in range(3):
        a = session_parts("sha256", [rb(rng.randrange(300)) for _ in range(3)], slot=31,
                          lane=0, resident=True)
        b = session_parts("sha224", [rb(rng.randrange(300)) for _ in range(4)], slot=32,
                          lane=1, resident=True)
        await run_sessions(env, [a, b], "resident SHA-224/256 sessions on both lanes")
    # A resident session on lane 1 while one-shot SHA-224/256 jobs run on lane 0 (the other
    # halves): the kept state survives their blocks, inits and clears.
    for _ in range(2):
        a = session_parts("sha256", [rb(rng.randrange(300)) for _ in range(4)], slot=33,
                          lane=1, resident=True)
        others = []
        for _ in range(6):
            o = env.make_job(rng.choice(("sha224", "sha256")), rng.randrange(400))
            o.force_lane = 0
            others.append([o])
        await run_sessions(env, [a] + others, "resident lane-1 session beside lane-0 jobs")
    env.summary("resident sessions")

    # Restore failures.
    def failing(alg, flags, slot, status, label, msg=b"xyz", resident=0):
        j = ClusterJob(alg, msg, flags=flags, label=label, expected=b"", slot=slot,
                       resident=resident)
        j.exp_status = status
        j.exp_detail = slot
        j.force_lane = 0
        return j

    env.ctx.valid[40] = False
    await env.run([failing("sha256", 0, 40, ST_CTX_INVALID, "update on an empty slot")])
    parts = session_parts("sha512", [rb(50), rb(60)], slot=41, lane=0)
    await run_sessions(env, [parts[:1]], "first part for the failure tests")
    await env.run([failing("sha384", 0, 41, ST_CTX_INVALID, "update in another algorithm"),
                   failing("sha512", FLAG_SQUEEZE, 41, ST_CTX_INVALID,
                           "squeeze on an absorb context")])
    await run_sessions(env, [parts[1:]], "the session still continues")
    sq = session_parts("shake128", [rb(10), rb(10)], 30, slot=42, lane=0)
    await run_sessions(env, [sq], "squeeze-phase context")
    await env.run([failing("shake128", 0, 42, ST_CTX_INVALID, "update on a squeeze context"),
                   failing("shake128", FLAG_LAST, 42, ST_CTX_INVALID,
                           "last part on a squeeze context"),
                   failing("shake128", FLAG_SQUEEZE, 42, ST_CTX_INVALID,
                           "resident squeeze on a lane that kept nothing", resident=1)])
    # sqz_pos of a squeeze-phase context out of its range 1..rate (metadata bits 39:32).
    sq = session_parts("shake256", [rb(10), rb(10)], 30, slot=44, lane=0)
    await run_sessions(env, [sq], "squeeze-phase context for the sqz_pos checks")
    good_meta = env.ctx.words[44][CTX_W_META]
    for pos in (0, model.block_bytes("shake256") + 1, 255):
        env.ctx.words[44][CTX_W_META] = (good_meta & ~(0xFF << 32)) | (pos << 32)
        await env.run([failing("shake256", FLAG_SQUEEZE, 44, ST_CTX_INVALID,
                               f"squeeze on a context with sqz_pos {pos}")])
    env.ctx.words[44][CTX_W_META] = good_meta
    # A resident part must name the slot that the lane kept.
    sq = session_parts("shake128", [rb(10), rb(10)], 30, slot=45, lane=0)
    await run_sessions(env, [sq], "kept squeeze-phase context of slot 45")
    await env.run([failing("shake128", FLAG_SQUEEZE, 46, ST_CTX_INVALID,
                           "resident squeeze naming another slot", resident=1)])
    # A SHA-224/256 job on lane 1 overwrites the upper halves of a kept Keccak context of
    # lane 0: a resident part after it must not continue from the bank.
    sq = session_parts("shake128", [rb(10), rb(10)], 30, slot=45, lane=0)
    await run_sessions(env, [sq], "kept squeeze-phase context of slot 45 again")
    other = env.make_job("sha256", 100)
    other.force_lane = 1
    await env.run([other], what="SHA-256 job on lane 1 beside the kept context")
    await env.run([failing("shake128", FLAG_SQUEEZE, 45, ST_CTX_INVALID,
                           "resident squeeze after lane 1 used the upper halves", resident=1)])
    for widx in (CTX_W_META, CTX_W_COUNT, CTX_W_COUNT + 1, CTX_W_STATE, CTX_W_STATE + 7,
                 CTX_W_PART):
        parts = session_parts("sha256", [rb(100), rb(30)], slot=43, lane=0)
        await run_sessions(env, [parts[:1]], "first part")
        env.ctx.uncorr.add((43, widx))
        bad = failing("sha256", FLAG_LAST, 43, ST_CTX_ECC, f"uncorrectable word {widx}")
        await env.run([bad])
        if env.ctx.valid[43]:
            env.loop.error("slot still valid after an uncorrectable word")
    env.summary("restore failures")

    # Random sessions mixed with one-shot jobs, two lanes where the algorithm allows.
    for rnd in range(3):
        sessions = []
        for k in range(6):
            alg = rng.choice(ALGS)
            xof = model.is_xof(alg)
            lane = rng.choice([0, 1]) if alg in ("sha224", "sha256") else 0
            sizes = [rng.randrange(0, 3 * model.block_bytes(alg)) for _ in
                     range(rng.randrange(2, 5))]
            sess = session_parts(alg, [rb(x) for x in sizes],
                                 rng.randrange(1, 300) if xof else None,
                                 [rng.randrange(1, 300) for _ in range(rng.randrange(3))]
                                 if xof else (), slot=48 + k,
                                 n=rb(rng.randrange(20)) if alg.startswith("cshake") else b"",
                                 lane=None if lane else None)
            for j in sess:
                j.force_lane = None
            sessions.append(sess)
        oneshots = [[env.make_job(rng.choice(ALGS), rng.randrange(500))] for _ in range(6)]
        await run_sessions(env, sessions + oneshots, f"random sessions, round {rnd}")
    env.summary("sessions")
    env.finish()
