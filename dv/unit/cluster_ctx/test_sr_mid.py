"""Midstate restore (hce_ctx_lane_req_t.mid): a chain or tree midstate must be an absorb-phase
OP_HASH context of the job's algorithm with part_bytes 0. SHA-2 (both SHA-224/256 lanes and
the 64-bit family): CTX_RES_OK, the eight state words written into the core with
ctx_core_wr_mid_o set (in the lane's half for SHA-224/256), the count to the padding lane;
Keccak: the 25 lanes, also with ctx_core_wr_mid_o set (the core's midstate store holds both
families). part_bytes not 0: CTX_RES_INVALID and no
core write; the same context without mid still restores (old behaviour). Restores without mid
never set ctx_core_wr_mid_o."""

import cocotb

import hce_hash_model as model
from hce_codes import ALG_CODE, OP_HASH, OP_CHAIN
from sr_env import RES_INVALID, RES_OK, SrEnv, meta_word


@cocotb.test()
async def test_sr_mid(dut):
    env = SrEnv(dut, seed=2101)
    await env.start()
    rng = env.rng
    err = env.loop.error
    cases = [("sha256", 0), ("sha256", 1), ("sha224", 1), ("sha512", 0), ("sha384", 0),
             ("sha512_256", 0), ("shake256", 0), ("sha3_256", 0)]
    for alg, lane in cases:
        keccak = model.is_keccak(alg)
        n = 25 if keccak else 8
        state = [rng.getrandbits(32 if alg in ("sha224", "sha256") else 64) for _ in range(n)]
        slot = rng.randrange(64)
        blk = model.rate_bytes(alg) if keccak else model.block_bytes(alg)
        count = blk * rng.randrange(0, 4)
        env.preload(slot, meta_word(ALG_CODE[alg], OP_HASH), state, count)
        # Midstate restore of a whole-block context.
        res, writes, pads = await env.run(lane, False, slot, ALG_CODE[alg], OP_HASH, mid=1)
        if res != RES_OK:
            err(f"{alg} lane {lane}: midstate restore result {res}, expected OK")
        if [w[0] for w in writes] != list(range(n)):
            err(f"{alg} lane {lane}: restore wrote indexes {[w[0] for w in writes]}")
        for idx, half, data, mid in writes:
            exp_mid = 1
            if mid != exp_mid:
                err(f"{alg} lane {lane} word {idx}: ctx_core_wr_mid_o {mid}, expected {exp_mid}")
            if alg in ("sha224", "sha256"):
                if half != 1 << lane or (data >> (32 * lane)) & 0xFFFFFFFF != state[idx]:
                    err(f"{alg} lane {lane} word {idx}: half {half:#b} data {data:#x}")
            elif half != 0b11 or data != state[idx]:
                err(f"{alg} word {idx}: half {half:#b} data {data:#x}, expected {state[idx]:#x}")
        if sorted(pads) != [0, 1]:
            err(f"{alg} lane {lane}: padding restore writes {pads}, expected the count only "
                f"(no tail: a midstate holds whole blocks)")
        # The lane's padding is released by the done pulse (the lane control holds it for the
        # whole midstate restore): by then both count words are in the padding lane and every
        # state word is in the core, and the pulse names the lane only.
        cnt_cys = [cy for cy, k in env.pad_cycles if k in (0, 1)]
        if not env.done:
            err(f"{alg} lane {lane}: no done pulse of a midstate restore")
        else:
            done_cy, done_mask, _ = env.done[0]
            if done_mask != 1 << lane:
                err(f"{alg} lane {lane}: done pulse lanes {done_mask:#b}")
            if len(cnt_cys) != 2 or max(cnt_cys) >= done_cy:
                err(f"{alg} lane {lane}: count writes in cycles {cnt_cys}, done in {done_cy}")
            if len(env.wr_cycles) != n or max(env.wr_cycles) >= done_cy:
                err(f"{alg} lane {lane}: state writes in cycles {env.wr_cycles}, done in "
                    f"{done_cy}")
        # Partial-block bytes: a midstate restore fails with no core write ...
        part = rng.randint(1, blk - 1)
        env.preload(slot, meta_word(ALG_CODE[alg], OP_HASH, part_bytes=part), state, count,
                    [rng.getrandbits(64) for _ in range(21)])
        res, writes, pads = await env.run(lane, False, slot, ALG_CODE[alg], OP_HASH, mid=1)
        if res != RES_INVALID:
            err(f"{alg} lane {lane} part_bytes {part}: midstate restore result {res}, "
                f"expected INVALID")
        if writes:
            err(f"{alg} lane {lane} part_bytes {part}: {len(writes)} core writes of a failed "
                f"midstate restore")
        # ... and a session restore of the same context works as before, without mid.
        res, writes, pads = await env.run(lane, False, slot, ALG_CODE[alg], OP_HASH, mid=0)
        if res != RES_OK:
            err(f"{alg} lane {lane} part_bytes {part}: session restore result {res}")
        if any(w[3] for w in writes):
            err(f"{alg} lane {lane}: ctx_core_wr_mid_o set on a restore without mid")
        # A context of another operation is no midstate.
        env.preload(slot, meta_word(ALG_CODE[alg], OP_CHAIN), state, count)
        res, _, _ = await env.run(lane, False, slot, ALG_CODE[alg], OP_HASH, mid=1)
        if res != RES_INVALID:
            err(f"{alg} lane {lane}: midstate restore of an op {OP_CHAIN} context: {res}")
    env.log.info("midstate restores: %d algorithms and lanes", len(cases))
    env.finish()
