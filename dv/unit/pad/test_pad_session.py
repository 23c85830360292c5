"""Multi-part sessions on one lane: non-final parts absorb whole blocks and keep the partial block
(buffer words and packer bytes), resumed parts continue at any byte offset. Each session runs
either resident (the lane keeps its state) or restored: another job runs on the lane and the
buffer is overwritten in between (sometimes after a flush), and the resumed part gets the
count, the partial-block words, and the tail (word index, packer, plain-SHAKE flag) from
restore writes while held, for SHA-224/256 mostly while the other lane runs a job of its own.
Every algorithm, cSHAKE with its prefix and HMAC with its ipad block in the first part, empty
and partial chunks; the session state read after each non-final part is checked against the
byte count, and the concatenated blocks against the framing of the whole message."""

import cocotb

from pad_bench import check_equal, check_stream, start_bench
from pad_env import RS_CNT_HI, RS_CNT_LO, RS_TAIL, RS_WORD
from pad_frames import (IPAD, KECCAK_ALGS, SHA2_ALGS, block_bytes, cshake_prefix,
                        hmac_key_block, is_sha2, keccak_suffix, md_pad, sponge_pad)
from pad_job import PadJob, cshake_job, hmac_job

MASK64 = (1 << 64) - 1


def first_part(rng, lane, alg, chunk):
    """First part of a session and its prefix bytes."""
    kind = rng.randrange(3)
    if alg.startswith("cshake") and kind:
        n, s = rng.randbytes(rng.randrange(0, 20)), rng.randbytes(rng.randrange(0, 200))
        job = cshake_job(lane, alg, chunk, n, s)
        return job, (cshake_prefix(alg, n, s) if (n or s) else b"")
    if is_sha2(alg) and kind == 1:
        key = rng.randbytes(rng.randrange(0, 65))
        return hmac_job(lane, alg, chunk, key), hmac_key_block(alg, key, IPAD)
    return PadJob(lane=lane, alg=alg, msg=chunk), b""


async def other_job(env, rng, lane):
    alg = rng.choice(("sha224", "sha256")) if lane else rng.choice(SHA2_ALGS + KECCAK_ALGS)
    job = PadJob(lane=lane, alg=alg, msg=rng.randbytes(rng.randrange(0, 300)))
    env.start(job)
    await env.wait_done(job)


async def run_session(loop, env, rng, lane, alg, restore):
    b = block_bytes(alg)
    nparts = rng.randrange(2, 5)
    chunks = [rng.randbytes(rng.choice((0, 1, 7, 8, b - 1, b, b + 1, rng.randrange(3 * b))))
              for _ in range(nparts)]
    blocks = []
    saved = None
    plain = False
    done = b""
    prefix = b""
    for i, chunk in enumerate(chunks):
        last = i == nparts - 1
        if i == 0:
            job, prefix = first_part(rng, lane, alg, chunk)
            plain = job.xof_plain
        else:
            job = PadJob(lane=lane, alg=alg, msg=chunk, resume=True)
        job.part = not last
        if i and restore:
            await other_job(env, rng, lane)
            if rng.random() < 0.5:
                env.flush(lane)
                await env.loop.cycles(2)
            env.clear_buffer()
            # SHA-224/256: the other lane runs a job of its own through the restore (stage 2
            # takes the restore words between its writes)
            beside = None
            if alg in ("sha224", "sha256") and rng.random() < 0.7:
                beside = PadJob(lane=lane ^ 1, alg=rng.choice(("sha224", "sha256")),
                                msg=rng.randbytes(rng.randrange(100, 600)))
                env.start(beside)
            env.hold_force[lane] = True
            env.start(job)
            st, words = saved
            env.restore(lane, RS_CNT_LO, st["cnt"] & MASK64)
            env.restore(lane, RS_CNT_HI, st["cnt"] >> 64)
            for w, word in enumerate(words):
                env.restore(lane, RS_WORD, int.from_bytes(word, "little"), widx=w)
            env.restore(lane, RS_TAIL, st["hold"], widx=st["widx"], nbytes=st["hold_n"],
                        plain=int(plain))
            await env.wait_restored()
            env.hold_force[lane] = False
        else:
            beside = None
            env.start(job)
        await env.wait_done(job)
        if beside is not None:
            await env.wait_done(beside)
            check_stream(loop, beside, md_pad(beside.alg, beside.msg, len(beside.msg)))
        blocks += job.blocks
        done += chunk
        if not last:
            st = env.sess(lane)
            nbytes = len(prefix) + len(done)
            want = {"cnt": nbytes, "widx": (nbytes % b) // 8, "hold_n": nbytes % 8,
                    "hold": int.from_bytes((prefix + done)[nbytes - nbytes % 8:], "little")}
            if st != want:
                loop.error(f"{job.describe()}: session state {st}, expected {want}")
            saved = (st, env.partial_words(job, st["widx"]))
    whole = PadJob(lane=lane, alg=alg, name=f"{alg} lane {lane} session of {nparts} parts "
                   f"{[len(c) for c in chunks]} restore {int(restore)} prefix {len(prefix)}")
    whole.blocks = blocks
    body = prefix + done
    if is_sha2(alg):
        exp = md_pad(alg, body, len(body))
    else:
        exp = sponge_pad(b, body, keccak_suffix(alg, plain=plain))
    check_stream(loop, whole, exp)


@cocotb.test()
async def test_pad_session(dut):
    loop, env, rng = await start_bench(dut, seed=606, seq_gap=0.2, key_gap=0.2,
                                       hold_rate=0.05, take_max=3)
    count = 0
    for alg in SHA2_ALGS + KECCAK_ALGS:
        lanes = (0, 1) if alg in ("sha224", "sha256") else (0,)
        for lane in lanes:
            for k in range(6):
                await run_session(loop, env, rng, lane, alg, restore=bool(k & 1))
                count += 1
    loop.log.info("%d sessions, %d buffer writes", count, env.writes)
    loop.check()
