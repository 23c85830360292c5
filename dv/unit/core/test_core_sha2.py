"""All six SHA-2 functions on one lane (SHA-224/256 on lane 0 and on lane 1 alone), lengths at
every block and length-field boundary of the first blocks, random stalls on every input and
random output backpressure; the final chaining state is also read back on the save port."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv, M32

SHA2 = ("sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256")


def lengths(alg, rng):
    bsz = model.block_bytes(alg)
    field = 8 if bsz == 64 else 16
    lens = {0, 1, bsz - field - 1, bsz - field, bsz - 1, bsz, bsz + 1, 2 * bsz - field,
            2 * bsz + rng.randrange(bsz)}
    return sorted(lens)


def read_back(env, alg, lane, state):
    def make_cb(i):
        def cb(data):
            got = (data >> (32 * lane)) & M32 if model.sha2_word_bits(alg) == 32 else data
            if got != state[i]:
                env.loop.error(f"{alg} lane {lane}: save port H{i} {got:#x}, "
                               f"expected {state[i]:#x}")
        return cb
    env.seq.add(("wait_idle",))
    for i in range(8):
        env.seq.add(("st_rd", i, make_cb(i)))


@cocotb.test()
async def test_core_sha2(dut):
    env = CoreEnv(dut, seed=101, ready_prob=0.7, sqz_gap=0.3, cmd_gap=0.1, bb_gap=0.1)
    await env.start()
    job = 0
    count = 0
    for alg in SHA2:
        lanes = (0, 1) if model.sha2_word_bits(alg) == 32 else (0,)
        for lane in lanes:
            for n in lengths(alg, env.rng):
                msg = env.rng.randbytes(n)
                env.sha2_job(alg, msg, job % 16, lane)
                read_back(env, alg, lane, model.sha2_states(alg, msg)[-1])
                if env.rng.random() < 0.3:
                    env.clear()
                job += 1
                count += 1
        await env.drain()
    env.log.info("SHA-2: %d messages, %d output words", count, env.sb.words)
    if env.sb.chunks_done != count:
        env.loop.error(f"{env.sb.chunks_done} squeeze commands completed, expected {count}")
    env.finish()
