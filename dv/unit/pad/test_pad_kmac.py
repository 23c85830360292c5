"""KMAC framing (SP 800-185 sections 2.3 and 4.3) on lane 0: bytepad(encode_string("KMAC") ||
encode_string(S), rate), S from the auxiliary segment; bytepad(encode_string(K), rate), K from
the key port; the message; right_encode(L); cSHAKE padding. KMAC128 and KMAC256 with S of
0..300 bytes (also where the first group ends exactly on the rate) and of 8 KiB and more, keys
of 0..64 bytes, messages of 0..2 blocks with every length within 9 bytes of a rate boundary, L
= 0 (KMACXOF), 8, 256, 2^32 and 8 (2^32 - 1) bits (and L with 1 to 5 value bytes); KMAC
sessions (prefixes in a non-final first part, right_encode in the resumed final part, resident
or restored). Streams are compared byte by byte; outputs, absorbed and squeezed by the model's
Keccak-f, with pycryptodome's KMAC (or its cSHAKE with N = "KMAC" where its KMAC does not take
the key length or L)."""

import cocotb

from pad_bench import check_equal, check_stream, near_boundaries, start_bench
from pad_digest import keccak_blocks_output, kmac_reference, split_blocks
from pad_frames import KECCAK_RATE, kmac_prefix, kmac_stream, right_encode
from pad_env import RS_CNT_HI, RS_CNT_LO, RS_TAIL, RS_WORD
from pad_job import PadJob, kmac_job

# L = 8 * out_len with a 32-bit out_len: at most 8 * (2^32 - 1), a 35-bit value with five
# value bytes (2^32 is the smallest L with five); 2^35 itself is not a KMAC length here. The
# list has right_encode values of one to five value bytes, each at its smallest and largest
# and with only the top bit of its leading byte set.
L_VALUES = (0, 8, 256, 1 << 32, 8 * ((1 << 32) - 1), 248, 1 << 16, (1 << 24) - 8, 1 << 24,
            (1 << 32) - 8, 1 << 15, 1 << 23, 1 << 31)


def out_len_of(l_bits):
    return l_bits // 8 if 0 < l_bits <= 512 else 64


def check_kmac(loop, env, job, key, s, msg, l_bits):
    rate = KECCAK_RATE[job.alg]
    exp = kmac_stream(job.alg, key, s, msg, l_bits)
    # the count holds every byte before the padding: prefixes, message, right_encode(L)
    want = len(kmac_prefix(job.alg, key, s)) + len(msg) + len(right_encode(l_bits))
    check_equal(loop, f"{job.describe()}: byte count", env.sess(job.lane)["cnt"], want)
    if check_stream(loop, job, exp):
        n = out_len_of(l_bits)
        out = keccak_blocks_output(job.alg, split_blocks(job.stream(), rate), n)
        check_equal(loop, f"{job.describe()}: KMAC output", out,
                    kmac_reference(job.alg, key, msg, s, l_bits, n))


@cocotb.test()
async def test_pad_kmac(dut):
    loop, env, rng = await start_bench(dut, seed=404, seq_gap=0.25, key_gap=0.3,
                                       hold_rate=0.05, take_max=4)
    count = 0
    for alg in ("cshake128", "cshake256"):
        rate = KECCAK_RATE[alg]
        first_full = rate - 11  # S that ends the first group on the rate (3-byte length)
        s_lens = [0, 1, 3, 4, 5, 8, 31, 32, first_full - 1, first_full, first_full + 1,
                  rate, 300, None]
        key_lens = [0, 1, 7, 8, 9, 16, 31, 32, 55, 63, 64, None]
        for i, ln in enumerate(near_boundaries(rate, 2)):
            sl = s_lens[i % len(s_lens)]
            kl = key_lens[(i // 2) % len(key_lens)]
            s = rng.randbytes(rng.randrange(0, 301) if sl is None else sl)
            key = rng.randbytes(rng.randrange(0, 65) if kl is None else kl)
            l_bits = L_VALUES[i % len(L_VALUES)] if i % 7 else 8 * rng.randrange(1, 65)
            msg = rng.randbytes(ln)
            job = kmac_job(0, alg, msg, key, s, l_bits)
            # a plain-SHAKE flag (as for a cSHAKE with an empty auxiliary segment) is ignored
            job.xof_plain = not s and bool((i // len(s_lens)) & 1)
            env.start(job)
            await env.wait_done(job)
            check_kmac(loop, env, job, key, s, msg, l_bits)
            count += 1
        # S of 8 KiB and more: three-byte left_encode of its length
        for sl in (8191, 8192, 9000):
            s = rng.randbytes(sl)
            key = rng.randbytes(rng.randrange(0, 65))
            msg = rng.randbytes(rng.randrange(0, 3 * rate))
            job = kmac_job(0, alg, msg, key, s, 256)
            env.start(job)
            await env.wait_done(job, max_cycles=200_000)
            check_kmac(loop, env, job, key, s, msg, 256)
            count += 1
        # Sessions: the prefixes in a non-final first part, right_encode in the final part
        for k in range(10):
            s = rng.randbytes(rng.choice((0, 5, first_full, rng.randrange(0, 301))))
            key = rng.randbytes(rng.choice((0, 16, 64, rng.randrange(0, 65))))
            l_bits = L_VALUES[k % len(L_VALUES)]
            m1 = rng.randbytes(rng.choice((0, rate - 1, rate, rate + 3, rng.randrange(400))))
            m2 = rng.randbytes(rng.choice((0, 1, 7, rng.randrange(300))))
            first = kmac_job(0, alg, m1, key, s, l_bits, tail=False)
            first.part = True
            env.start(first)
            await env.wait_done(first)
            body = kmac_prefix(alg, key, s) + m1
            whole = len(body) - len(body) % rate
            check_stream(loop, first, body[:whole], final_part=False)
            last = PadJob(lane=0, alg=alg, msg=m2, resume=True, kmac_tail=True, kmac_l=l_bits)
            if k & 1:
                # restored: another job on the lane, the buffer overwritten, then the count,
                # the partial-block words and the tail (a plain-SHAKE flag in the tail is
                # ignored by a KMAC final part)
                st = env.sess(0)
                words = env.partial_words(first, st["widx"])
                other = PadJob(lane=0, alg="sha3_256", msg=rng.randbytes(rng.randrange(200)))
                env.start(other)
                await env.wait_done(other)
                env.clear_buffer()
                env.hold_force[0] = True
                env.start(last)
                env.restore(0, RS_CNT_LO, st["cnt"] & ((1 << 64) - 1))
                env.restore(0, RS_CNT_HI, st["cnt"] >> 64)
                for w, word in enumerate(words):
                    env.restore(0, RS_WORD, int.from_bytes(word, "little"), widx=w)
                env.restore(0, RS_TAIL, st["hold"], widx=st["widx"], nbytes=st["hold_n"],
                            plain=int(not s))
                await env.wait_restored()
                env.hold_force[0] = False
            else:
                env.start(last)
            await env.wait_done(last)
            exp = kmac_stream(alg, key, s, m1 + m2, l_bits)
            joined = PadJob(lane=0, alg=alg, name=f"KMAC session {last.describe()}")
            joined.blocks = first.blocks + last.blocks
            if check_stream(loop, joined, exp):
                n = out_len_of(l_bits)
                out = keccak_blocks_output(alg, split_blocks(joined.stream(), rate), n)
                check_equal(loop, f"{joined.describe()}: KMAC output", out,
                            kmac_reference(alg, key, m1 + m2, s, l_bits, n))
            count += 1
    loop.log.info("%d KMAC jobs, %d buffer writes", count, env.writes)
    loop.check()
