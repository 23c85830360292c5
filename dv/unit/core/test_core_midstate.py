"""Midstate register M: a prefix's chaining value restored with st_wr_mid_i, then several
CORE_INIT mid + CORE_BLOCK passes (a chain or tree step each), every digest against hashlib
of prefix || step message; a chaining update, CORE_INIT without mid and a restore write
without st_wr_mid_i leave M alone; the two SHA-224/256 lanes keep their own M (dual-lane
passes from two prefixes); CORE_CLEAR of a half zeroes M of that half; a Keccak midstate
(25 words) restored the same way starts Keccak passes of CORE_INIT with mid."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv, M32
from hce_codes import ALG_CODE, CORE_CLEAR, CORE_INIT
from ref_digest import library_digest


def step_msgs(rng, alg, count):
    """Step messages that fit one block with their padding (as a chain template does),
    now and then one that needs two blocks."""
    blk = model.block_bytes(alg)
    tail = 9 if model.sha2_word_bits(alg) == 32 else 17
    out = []
    for _ in range(count):
        if rng.random() < 0.15:
            out.append(rng.randbytes(rng.randrange(blk - tail + 1, 2 * blk - tail)))
        else:
            out.append(rng.randbytes(rng.randrange(1, blk - tail + 1)))
    return out


def restore_mid(env, alg, lane, h, mid=1):
    """Restore writes of H0..H7 into one lane's halves (the 64-bit modes use both)."""
    w = model.sha2_word_bits(alg)
    for i in range(8):
        if w == 32:
            env.seq.add(("st_wr", i, 1 << lane, (h[i] << 32 * lane) | env.rng.getrandbits(32)
                         << 32 * (1 - lane), mid))
        else:
            env.seq.add(("st_wr", i, 0b11, h[i], mid))


def lane_mask(alg, lane):
    return 1 << lane if model.sha2_word_bits(alg) == 32 else 0b01


def run_pass(env, alg, lane, prefix, msg, job, label, mid=1):
    """CORE_INIT mid, the step's blocks (its padding counts the prefix), the digest."""
    blocks = model.sha2_pad(alg, prefix + msg)[len(prefix) // model.block_bytes(alg):]
    env.init(alg, lane_mask(alg, lane), mid)
    for blk in blocks:
        env.block(alg, {lane: blk} if model.sha2_word_bits(alg) == 32 else {0: blk})
    exp = library_digest(alg, prefix + msg, model.digest_bytes(alg))
    env.squeeze(label, job, lane, alg, 0, len(exp), True, exp)


def read_lane_expect(env, idx, exp, what, lane, w):
    def cb(data):
        got = (data >> (32 * lane)) & M32 if w == 32 else data
        if got != exp:
            env.loop.error(f"{what}: st_rd idx {idx} = {got:#x}, expected {exp:#x}")
    env.seq.add(("st_rd", idx, cb))


@cocotb.test()
async def test_core_midstate(dut):
    env = CoreEnv(dut, seed=909, ready_prob=0.7, cmd_gap=0.1)
    await env.start()
    rng = env.rng
    job = 0
    passes = 0
    # One lane: every SHA-2 algorithm, both SHA-224/256 lanes, prefixes of 0..3 blocks.
    for alg in model.SHA2_ALGS:
        w = model.sha2_word_bits(alg)
        for lane in ((0, 1) if w == 32 else (0,)):
            for nblk in (0, 1, rng.randrange(2, 4)):
                prefix = rng.randbytes(nblk * model.block_bytes(alg))
                h = model.sha2_states(alg, prefix)[nblk]
                # Pass 0: CORE_INIT (IV), the midstate restore, the first step.
                env.init(alg, lane_mask(alg, lane))
                env.seq.add(("wait_idle",))
                restore_mid(env, alg, lane, h)
                msgs = step_msgs(rng, alg, rng.randrange(3, 6))
                blocks = model.sha2_pad(alg, prefix + msgs[0])[nblk:]
                for blk in blocks:
                    env.block(alg, {lane: blk} if w == 32 else {0: blk})
                exp = library_digest(alg, prefix + msgs[0], model.digest_bytes(alg))
                env.squeeze(f"{alg} lane {lane} prefix {nblk} pass 0", job, lane, alg, 0,
                            len(exp), True, exp)
                job += 1
                # A restore write without st_wr_mid_i changes H, never M.
                if rng.random() < 0.5:
                    env.seq.add(("wait_idle",))
                    restore_mid(env, alg, lane, [rng.getrandbits(w) for _ in range(8)], 0)
                for k, msg in enumerate(msgs[1:], 1):
                    run_pass(env, alg, lane, prefix, msg, job,
                             f"{alg} lane {lane} prefix {nblk} pass {k}")
                    job += 1
                    passes += 1
                # CORE_INIT without mid still loads the IV.
                m = rng.randbytes(rng.randrange(200))
                env.sha2_job(alg, m, job, lane)
                job += 1
                # CORE_INIT with mid again: M survived the IV job.
                run_pass(env, alg, lane, prefix, msgs[0], job,
                         f"{alg} lane {lane} prefix {nblk} after an IV job")
                job += 1
                passes += 1
            await env.drain()
    # Dual lane: two prefixes, one per lane; passes in lockstep (mid on both lanes) and alone.
    for alg0, alg1 in (("sha256", "sha256"), ("sha224", "sha256"), ("sha256", "sha224")):
        p0 = rng.randbytes(64 * rng.randrange(0, 3))
        p1 = rng.randbytes(64 * rng.randrange(0, 3))
        h0 = model.sha2_states(alg0, p0)[len(p0) // 64]
        h1 = model.sha2_states(alg1, p1)[len(p1) // 64]
        env.init(alg0, 0b01)
        env.init(alg1, 0b10)
        env.seq.add(("wait_idle",))
        restore_mid(env, alg0, 0, h0)
        restore_mid(env, alg1, 1, h1)
        for k in range(4):
            m0 = step_msgs(rng, alg0, 1)[0][:55]
            m1 = step_msgs(rng, alg1, 1)[0][:55]
            if alg0 == alg1 and rng.random() < 0.5:
                env.init(alg0, 0b11, 1)
            else:
                env.init(alg0, 0b01, 1)
                env.init(alg1, 0b10, 1)
            b0 = model.sha2_pad(alg0, p0 + m0)[len(p0) // 64:]
            b1 = model.sha2_pad(alg1, p1 + m1)[len(p1) // 64:]
            env.block(alg0, {0: b0[0], 1: b1[0]})
            e0 = library_digest(alg0, p0 + m0, model.digest_bytes(alg0))
            e1 = library_digest(alg1, p1 + m1, model.digest_bytes(alg1))
            env.squeeze(f"dual {alg0} lane 0 pass {k}", job, 0, alg0, 0, len(e0), True, e0,
                        env.sha2_dig_check(alg0, 0, model.sha2_compress(alg0, h0, b0[0])))
            env.squeeze(f"dual {alg1} lane 1 pass {k}", job + 1, 1, alg1, 0, len(e1), True, e1,
                        env.sha2_dig_check(alg1, 1, model.sha2_compress(alg1, h1, b1[0])))
            job += 2
            passes += 2
        # Lane 1 alone, lane 0 alone: each still starts from its own prefix.
        run_pass(env, alg1, 1, p1, rng.randbytes(20), job, f"dual {alg1} lane 1 alone")
        run_pass(env, alg0, 0, p0, rng.randbytes(30), job + 1, f"dual {alg0} lane 0 alone")
        job += 2
        passes += 2
        await env.drain()
    # CORE_CLEAR of one half zeroes M of that half only.
    p0 = rng.randbytes(64)
    p1 = rng.randbytes(128)
    h0 = model.sha2_states("sha256", p0)[1]
    h1 = model.sha2_states("sha256", p1)[2]
    env.init("sha256", 0b11)
    env.seq.add(("wait_idle",))
    restore_mid(env, "sha256", 0, h0)
    restore_mid(env, "sha256", 1, h1)
    env.cmd(CORE_CLEAR, 0b10)
    env.seq.add(("wait_idle",))
    env.bb_shadow = [None] * len(env.bb_shadow)
    env.init("sha256", 0b11, 1)
    env.seq.add(("wait_idle",))
    for i in range(8):
        read_lane_expect(env, i, 0, "lane 1 M after CORE_CLEAR", 1, 32)
        read_lane_expect(env, i, h0[i], "lane 0 M beside a cleared lane 1", 0, 32)
    run_pass(env, "sha256", 0, p0, rng.randbytes(40), job, "lane 0 after lane 1 clear")
    job += 1
    await env.drain()
    # 64-bit mode clear: both halves of M are zero afterwards.
    p = rng.randbytes(128)
    env.init("sha512", 0b01)
    env.seq.add(("wait_idle",))
    restore_mid(env, "sha512", 0, model.sha2_states("sha512", p)[1])
    env.clear()
    env.init("sha512", 0b01, 1)
    env.seq.add(("wait_idle",))
    for i in range(8):
        read_lane_expect(env, i, 0, "SHA-512 M after CORE_CLEAR", 0, 64)
    await env.drain()
    # Keccak: a midstate of one or two rate blocks restored with st_wr_mid_i (after a Keccak
    # CORE_INIT, which sets the mode), then passes of CORE_INIT with mid and the step's blocks;
    # an IV job in between leaves the store alone.
    for alg in ("sha3_256", "shake256"):
        rate = model.RATE_BYTES[alg]
        for nblk in (1, 2):
            prefix = rng.randbytes(nblk * rate)
            state = model.keccak_absorb([0] * 25, [prefix[i:i + rate]
                                                   for i in range(0, len(prefix), rate)])
            env.seq.add(("cmd", CORE_INIT, 0b01, ALG_CODE[alg], 0))
            env.seq.add(("wait_idle",))
            for i in range(25):
                env.seq.add(("st_wr", i, 0b11, state[i], 1))
            for k in range(3):
                msg = rng.randbytes(rng.randrange(2 * rate))
                env.seq.add(("cmd", CORE_INIT, 0b01, ALG_CODE[alg], 1))
                for blk in model.keccak_blocks(alg, prefix + msg)[nblk:]:
                    env.block(alg, {0: blk})
                exp = library_digest(alg, prefix + msg, model.digest_bytes(alg))
                env.squeeze(f"{alg} pass {k} from a {nblk}-block Keccak midstate", job, 0, alg,
                            0, len(exp), True, exp)
                job += 1
                passes += 1
                if k == 1:
                    # a plain Keccak job between passes: CORE_INIT without mid starts from zero
                    plain = rng.randbytes(rng.randrange(300))
                    env.seq.add(("cmd", CORE_INIT, 0b01, ALG_CODE[alg], 0))
                    for blk in model.keccak_blocks(alg, plain):
                        env.block(alg, {0: blk})
                    exp = library_digest(alg, plain, model.digest_bytes(alg))
                    env.squeeze(f"{alg} IV job between midstate passes", job, 0, alg, 0,
                                len(exp), True, exp)
                    job += 1
            await env.drain()
    env.log.info("midstate: %d passes from a restored midstate, %d jobs", passes, job)
    env.finish()
