"""Save/restore port: midstates read on st_rd after some blocks equal the model's; a state
written on st_wr after CORE_INIT continues a message to the right digest (SHA-512, one lane of
a dual SHA-256 pair, SHAKE256); after CORE_CLEAR every index reads zero."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv, M32


def read_expect(env, idx, exp, what, lane=None):
    def cb(data):
        got = data if lane is None else (data >> (32 * lane)) & M32
        if got != exp:
            env.loop.error(f"{what}: st_rd idx {idx} = {got:#x}, expected {exp:#x}")
    env.seq.add(("st_rd", idx, cb))


@cocotb.test()
async def test_core_save_restore(dut):
    env = CoreEnv(dut, seed=808)
    await env.start()
    rng = env.rng
    # SHA-512: 2 blocks, save; CLEAR reads zero; INIT, restore, finish.
    msg = rng.randbytes(400)
    blocks = model.sha2_pad("sha512", msg)
    states = model.sha2_states("sha512", msg)
    env.init("sha512", 0b01)
    for blk in blocks[:2]:
        env.block("sha512", {0: blk})
    env.seq.add(("wait_idle",))
    for i in range(8):
        read_expect(env, i, states[2][i], "SHA-512 midstate after 2 blocks")
    env.clear()
    env.seq.add(("wait_idle",))
    for i in range(25):
        read_expect(env, i, 0, "after CORE_CLEAR")
    env.init("sha512", 0b01)
    env.seq.add(("wait_idle",))
    for i in range(8):
        env.seq.add(("st_wr", i, 0b11, states[2][i]))
    for blk in blocks[2:]:
        env.block("sha512", {0: blk})
    exp = model.digest("sha512", msg)
    env.squeeze("SHA-512 restored", 1, 0, "sha512", 0, 64, True, exp,
                env.sha2_dig_check("sha512", 0, states[-1]))
    await env.drain()
    # Dual SHA-256: lane 1 restored with another message's midstate, lane 0 untouched.
    m0 = rng.randbytes(300)
    m1 = rng.randbytes(260)
    b0 = model.sha2_pad("sha256", m0)
    b1 = model.sha2_pad("sha256", m1)
    s1 = model.sha2_states("sha256", m1)
    env.init("sha256", 0b11)
    env.block("sha256", {0: b0[0], 1: rng.randbytes(64)})
    env.seq.add(("wait_idle",))
    for i in range(8):
        env.seq.add(("st_wr", i, 0b10, s1[2][i] << 32 | rng.getrandbits(32)))
    for i in range(8):
        read_expect(env, i, s1[2][i], "lane 1 after restore", lane=1)
    for k in range(1, max(len(b0), len(b1) - 1)):
        blks = {}
        if k < len(b0):
            blks[0] = b0[k]
        if k + 1 < len(b1):
            blks[1] = b1[k + 1]
        env.block("sha256", blks)
    e0 = model.digest("sha256", m0)
    e1 = model.digest("sha256", m1)
    env.squeeze("dual lane 0 beside a restored lane 1", 2, 0, "sha256", 0, 32, True, e0)
    env.squeeze("dual lane 1 restored", 3, 1, "sha256", 0, 32, True, e1)
    await env.drain()
    # SHAKE256: absorb 2 blocks, save 25 lanes, restore into a fresh core, finish.
    msg = rng.randbytes(500)
    blocks = model.keccak_blocks("shake256", msg)
    st = [0] * 25
    env.init("shake256", 0b01)
    for blk in blocks[:2]:
        env.block("shake256", {0: blk})
        st = model.keccak_f(model.keccak_absorb_block(st, blk))
    env.seq.add(("wait_idle",))
    for i in range(25):
        read_expect(env, i, st[i], "SHAKE256 state after 2 blocks")
    env.clear()
    env.init("shake256", 0b01)
    env.seq.add(("wait_idle",))
    for i in range(25):
        env.seq.add(("st_wr", i, 0b11, st[i]))
    for blk in blocks[2:]:
        env.block("shake256", {0: blk})
    exp = model.digest("shake256", msg, 100)
    env.squeeze("SHAKE256 restored", 4, 0, "shake256", 0, 100, True, exp)
    await env.drain()
    # Random full 1600-bit states: CORE_PERMUTE, then all 25 lanes (capacity too) read back.
    for k in range(6):
        st = [rng.getrandbits(64) for _ in range(25)]
        env.init(rng.choice(("shake128", "sha3_512", "shake256")), 0b01)
        env.seq.add(("wait_idle",))
        for i in range(25):
            env.seq.add(("st_wr", i, 0b11, st[i]))
        env.permute()
        env.seq.add(("wait_idle",))
        exp_st = model.keccak_f(st)
        for i in range(25):
            read_expect(env, i, exp_st[i], f"Keccak-f of random state {k}")
        await env.drain()
    # Random SHA-2 midstates: one block from an arbitrary H, read back.
    for alg in model.SHA2_ALGS:
        w = model.sha2_word_bits(alg)
        for lane in ((0, 1) if w == 32 else (0,)):
            h = [rng.getrandbits(w) for _ in range(8)]
            blk = rng.randbytes(model.block_bytes(alg))
            mask = 1 << lane if w == 32 else 0b01
            env.init(alg, mask)
            env.seq.add(("wait_idle",))
            for i in range(8):
                data = h[i] << 32 * lane if w == 32 else h[i]
                env.seq.add(("st_wr", i, 0b11 if w == 64 else mask, data))
            env.block(alg, {lane: blk} if w == 32 else {0: blk})
            env.seq.add(("wait_idle",))
            exp_h = model.sha2_compress(alg, h, blk)
            for i in range(8):
                read_expect(env, i, exp_h[i], f"{alg} lane {lane} from a random H",
                            lane=lane if w == 32 else None)
            await env.drain()
    env.finish()
