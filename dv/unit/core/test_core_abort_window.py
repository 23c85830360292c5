"""abort_i at every offset through a block (every 3rd cycle from the capture to past the end):
the aborted lane's chaining value must be exactly the value before the block (offsets inside
the rounds) or, for an abort that only reaches the core after the block ended, the value after
it; never a mix of the two. The other lane's result must never change. Read back on the save
port. SHA-256 pairs (lane 1 aborted while lane 0 continues) and SHA-512. With two SHA-2 rounds per
cycle (make SHA2_RPC=2) the rounds take half the cycles."""

import os

import cocotb

import hce_hash_model as model
from core_env import CoreEnv, M32

RPC = int(os.environ.get("HCE_SHA2_RPC", "1") or "1")
ROUNDS = {"sha256": 64, "sha512": 80}
CYCLES = {alg: n // RPC for alg, n in ROUNDS.items()}  # round cycles of a block


def read_h(env, store):
    env.seq.add(("wait_idle",))
    for i in range(8):
        env.seq.add(("st_rd", i, store.append))


@cocotb.test()
async def test_core_abort_window(dut):
    env = CoreEnv(dut, seed=1212)
    await env.start()
    rng = env.rng
    results = []
    for alg in ("sha256", "sha512"):
        for offset in range(0, ROUNDS[alg] + 16, 3):
            if alg == "sha256":
                m0, m1 = rng.randbytes(150), rng.randbytes(120)
                b0, b1 = model.sha2_pad(alg, m0), model.sha2_pad(alg, m1)
                s0, s1 = model.sha2_states(alg, m0), model.sha2_states(alg, m1)
                env.init(alg, 0b11)
                env.block(alg, {0: b0[0], 1: b1[0]})
                env.block(alg, {0: b0[1], 1: b1[1]})
                env.seq.add(("wait_taken", env.blocks_issued))
                env.seq.add(("delay", offset))
                env.seq.add(("abort", 0b10))
                env.block(alg, {0: b0[2]})
                exp = model.digest(alg, m0)
                env.squeeze(f"lane 0 beside an abort at +{offset}", 1, 0, alg, 0, 32, True, exp)
                words = []
                read_h(env, words)
                await env.drain()
                got = [(w >> 32) & M32 for w in words]
                before, after = s1[1], s1[2]
            else:
                m = rng.randbytes(200)
                b = model.sha2_pad(alg, m)
                s = model.sha2_states(alg, m)
                env.init(alg, 0b01)
                env.block(alg, {0: b[0]})
                env.block(alg, {0: b[1]})
                env.seq.add(("wait_taken", env.blocks_issued))
                env.seq.add(("delay", offset))
                env.seq.add(("abort", 0b01))
                words = []
                read_h(env, words)
                await env.drain()
                got = words
                before, after = s[1], s[2]
            kind = "before" if got == before else "after" if got == after else "MIX"
            results.append((alg, offset, kind))
            if kind == "MIX":
                env.loop.error(f"{alg}: abort {offset} cycles after the block capture left H "
                               f"= {[hex(x) for x in got]}, neither the value before "
                               f"{[hex(x) for x in before]} nor after the block")
            elif kind == "after" and offset < CYCLES[alg] - 8:
                env.loop.error(f"{alg}: abort {offset} cycles after the block capture (inside "
                               f"the {CYCLES[alg]} round cycles) did not discard the block's "
                               f"update")
            env.clear()
    env.log.info("abort window: %s", " ".join(f"{a}+{o}:{k}" for a, o, k in results))
    env.finish()
