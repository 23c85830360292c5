"""Restored sessions whose byte count is within a few bytes below a multiple of 2^64: the
resumed part's bytes carry the count's low word into its high word, and the 128-bit length
field of SHA-384/512 (the bit count, big-endian, FIPS 180-4 section 5.1.2) must hold the carry.
Each case restores the count, the partial block (words and the packer tail) while the lane is
held, resumes with a chunk that crosses 2^64 (within the partial block, over a block boundary
and over several blocks), and checks the blocks against the framing of the whole message."""

import cocotb

from pad_bench import check_stream, start_bench
from pad_env import RS_CNT_HI, RS_CNT_LO, RS_TAIL, RS_WORD
from pad_frames import block_bytes, md_pad
from pad_job import PadJob

MASK64 = (1 << 64) - 1


async def run_case(loop, env, rng, alg, count, chunk_len):
    lane = 0
    b = block_bytes(alg)
    held = rng.randbytes(count % b)  # the restored partial block
    chunk = rng.randbytes(chunk_len)
    # another job on the lane first, and a buffer overwritten since, as for any restore
    pre = PadJob(lane=lane, alg=alg, msg=rng.randbytes(rng.randrange(0, 300)))
    env.start(pre)
    await env.wait_done(pre)
    env.clear_buffer()
    job = PadJob(lane=lane, alg=alg, msg=chunk, resume=True,
                 name=f"{alg} count {count:#x} + {chunk_len} bytes")
    widx, hold_n = len(held) // 8, len(held) % 8
    env.hold_force[lane] = True
    env.start(job)
    env.restore(lane, RS_CNT_LO, count & MASK64)
    env.restore(lane, RS_CNT_HI, count >> 64)
    for w in range(widx):
        env.restore(lane, RS_WORD, int.from_bytes(held[8 * w:8 * w + 8], "little"), widx=w)
    env.restore(lane, RS_TAIL, int.from_bytes(held[8 * widx:], "little"), widx=widx,
                nbytes=hold_n, plain=0)
    await env.wait_restored()
    env.hold_force[lane] = False
    await env.wait_done(job)
    check_stream(loop, job, md_pad(alg, held + chunk, count + chunk_len))


@cocotb.test()
async def test_pad_count_carry(dut):
    loop, env, rng = await start_bench(dut, seed=707, seq_gap=0.2, key_gap=0.2,
                                       hold_rate=0.05, take_max=3)
    count = 0
    for alg in ("sha512", "sha384", "sha512_256"):
        for high in (1, 3):
            for below in (8, 3, 1):
                for chunk_len in (below + 4, 64, 300):
                    await run_case(loop, env, rng, alg, (high << 64) - below, chunk_len)
                    count += 1
    loop.log.info("%d restored sessions across a 2^64 byte count", count)
    loop.check()
