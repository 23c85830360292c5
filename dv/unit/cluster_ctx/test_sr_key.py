"""Key fields of a MAC session context: a save writes the request's key_slot and key_gen into
the metadata word (bits 47:40 and 55:48 of hce_ctx_meta_t) beside the other fields; a restore
with key_chk compares both with the metadata (a mismatch of either is CTX_RES_INVALID with no
core write); a restore without key_chk ignores them (old behaviour)."""

import cocotb

from hce_codes import ALG_CODE, OP_HASH, OP_HMAC, OP_KMAC
from sr_env import RES_INVALID, RES_OK, SrEnv, meta_word


@cocotb.test()
async def test_sr_key(dut):
    env = SrEnv(dut, seed=2201)
    await env.start()
    rng = env.rng
    err = env.loop.error
    for k in range(12):
        alg, op = rng.choice((("sha256", OP_HMAC), ("sha512", OP_HMAC), ("cshake128", OP_KMAC),
                              ("cshake256", OP_KMAC), ("sha384", OP_HASH)))
        lane = rng.randrange(2) if alg == "sha256" else 0
        slot = rng.randrange(64)
        ks = rng.randrange(16)
        kg = rng.randrange(256)
        blk = {"sha256": 64, "cshake128": 168, "cshake256": 136}.get(alg, 128)
        cnt = blk * rng.randrange(1, 5)
        res, _, _ = await env.run(lane, True, slot, ALG_CODE[alg], op, key_slot=ks, key_gen=kg,
                                  pad_cnt=cnt)
        if res != RES_OK:
            err(f"save {k}: result {res}")
        exp = meta_word(ALG_CODE[alg], op, key_slot=ks, key_gen=kg)
        got = env.store.words[slot][0]
        if got != exp or not env.store.valid[slot]:
            err(f"save {k} ({alg}): metadata {got:#x}, expected {exp:#x}")
        if env.store.words[slot][1] != cnt:
            err(f"save {k}: count {env.store.words[slot][1]}, expected {cnt}")
        # Restores: matching key fields, each field wrong, and no check.
        for ks2, kg2, chk, want in ((ks, kg, 1, RES_OK), (ks ^ 1, kg, 1, RES_INVALID),
                                    (ks, (kg + 1) % 256, 1, RES_INVALID),
                                    (ks ^ 3, kg ^ 0x80, 0, RES_OK)):
            res, writes, _ = await env.run(lane, False, slot, ALG_CODE[alg], op, key_slot=ks2,
                                           key_gen=kg2, key_chk=chk)
            if res != want:
                err(f"restore {k} ({alg}) key {ks2}/{kg2} chk {chk}: result {res}, "
                    f"expected {want}")
            if want == RES_INVALID and writes:
                err(f"restore {k}: {len(writes)} core writes of a failed restore")
            if want == RES_OK and len(writes) != (25 if alg.startswith("cshake") else 8):
                err(f"restore {k}: {len(writes)} core writes")
    env.log.info("key fields: 12 saves, 48 restores")
    env.finish()
