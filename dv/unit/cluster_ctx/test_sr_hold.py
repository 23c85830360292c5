"""Core hold of the save/restore engine: the engine asks for the core (core_req_o) only while it
uses the core's ports, so the other lane's core commands run during the rest of a save or a
restore. For SHA-256 (both lanes), SHA-512 and SHA3-256: restore and save of a context with a
partial block; every core port access falls in a held, drained stretch (checked every cycle by
the environment), the core is held in one stretch per operation and is released before the
operation's done pulse, with the store's metadata and count words still to move. INFO: the
cycles the core was held against the cycles of the whole operation."""

import cocotb

import hce_hash_model as model
from hce_codes import ALG_CODE, OP_HASH
from sr_env import RES_OK, SrEnv, meta_word


@cocotb.test()
async def test_sr_hold(dut):
    env = SrEnv(dut, seed=2301)
    await env.start()
    rng = env.rng
    err = env.loop.error
    for alg, lane in (("sha256", 0), ("sha256", 1), ("sha512", 0), ("sha3_256", 0)):
        keccak = model.is_keccak(alg)
        n = 25 if keccak else 8
        state = [rng.getrandbits(32 if alg == "sha256" else 64) for _ in range(n)]
        slot = rng.randrange(64)
        env.preload(slot, meta_word(ALG_CODE[alg], OP_HASH, part_bytes=20), state, 1000,
                    part=[rng.getrandbits(64) for _ in range(3)])
        for save in (False, True):
            env.hold_cycles = []
            t0 = env.loop.cycle
            res, _, _ = await env.run(lane, save, slot, ALG_CODE[alg], OP_HASH, pad_cnt=1000)
            done_at = env.done[0][0] - t0
            if res != RES_OK:
                err(f"{alg} lane {lane} {'save' if save else 'restore'}: result {res}")
            if len(env.hold_cycles) != 1:
                err(f"{alg}: core held in {len(env.hold_cycles)} stretches")
                continue
            hold = env.hold_cycles[0]
            if hold >= done_at:
                err(f"{alg} {'save' if save else 'restore'}: core held {hold} of {done_at} "
                    f"cycles, not released before done")
            cocotb.log.info(f"INFO: {alg} lane {lane} {'save' if save else 'restore'}: core "
                            f"held {hold} cycles of {done_at}")
    env.finish()
