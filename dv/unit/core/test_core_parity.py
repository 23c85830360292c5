"""State-bank lane parity: an injected flip on a state-bank write is reported on par_err_o /
par_grp_o for the right lane and group; no report without injection; after CORE_CLEAR the core
runs clean jobs."""

import cocotb

import hce_hash_model as model
from core_env import CoreEnv


async def inject(env, alg, blocks_by_lane_list, mask_init, dbl, bit_a, bit_b, what):
    """Run the given blocks, inject during the rounds of the second block, wait, clear."""
    env.par.allow = True
    start = len(env.par.events)
    env.init(alg, mask_init)
    for i, blocks in enumerate(blocks_by_lane_list):
        env.block(alg, blocks)
        if i == 1:
            env.seq.add(("wait_taken", env.blocks_issued))
            env.seq.add(("delay", 6))
            env.seq.add(("inj", dbl, bit_a, bit_b))
    env.seq.add(("wait_idle",))
    await env.drain(what=what)
    await env.loop.cycles(10)
    events = env.par.events[start:]
    env.clear()
    env.seq.add(("wait_idle",))
    await env.drain()
    await env.loop.cycles(5)
    env.par.allow = False
    if not events:
        env.loop.error(f"{what}: no par_err_o pulse after injection")
    return events


@cocotb.test()
async def test_core_parity(dut):
    env = CoreEnv(dut, seed=606)
    await env.start()
    rng = env.rng
    # SHA-512, one flip in bit 5 of R18 (a working variable): lane 0, lower group only.
    blks = [{0: b} for b in model.sha2_pad("sha512", rng.randbytes(400))]
    ev = await inject(env, "sha512", blks, 0b01, 0, 18, 5, "SHA-512 single flip")
    for cyc, err, grp in ev:
        if err & 0b10:
            env.loop.error(f"SHA-512 single flip: par_err_o={err:#b} names lane 1")
        if grp & 0b10:
            env.loop.error(f"SHA-512 single flip in bit 5: par_grp_o={grp:#06b} names the "
                           f"upper group")
    if ev and not any(grp & 0b01 for _, _, grp in ev):
        env.loop.error(f"SHA-512 single flip in bit 5: par_grp_o never names the lower group")
    env.sha2_job("sha512", rng.randbytes(150), 1)
    await env.drain()
    # Dual SHA-256, flip bit 40 of R20: the upper lane (lane 1) only.
    b0 = model.sha2_pad("sha256", rng.randbytes(250))
    b1 = model.sha2_pad("sha256", rng.randbytes(250))
    blks = [{0: x, 1: y} for x, y in zip(b0, b1)]
    ev = await inject(env, "sha256", blks, 0b11, 0, 20, 40, "dual SHA-256 flip in lane 1")
    for cyc, err, grp in ev:
        if err & 0b01:
            env.loop.error(f"flip in bit 40 (lane 1): par_err_o={err:#b} names lane 0")
    # Dual SHA-256, flip bit 3 of R17: the lower lane only.
    ev = await inject(env, "sha256", blks, 0b11, 0, 17, 3, "dual SHA-256 flip in lane 0")
    for cyc, err, grp in ev:
        if err & 0b10:
            env.loop.error(f"flip in bit 3 (lane 0): par_err_o={err:#b} names lane 1")
    env.dual_job("sha256", rng.randbytes(80), "sha224", rng.randbytes(90), 2, 3)
    await env.drain()
    # SHAKE256, double flip (bits 9 and 41 of lane 7): both groups of lane 0.
    blks = [{0: b} for b in model.keccak_blocks("shake256", rng.randbytes(500))]
    ev = await inject(env, "shake256", blks, 0b01, 1, 7, 9, "SHAKE256 double flip")
    if ev and not any((grp & 0b11) == 0b11 for _, _, grp in ev):
        env.loop.error("SHAKE256 flip of bits 9 and 41: par_grp_o never names both groups "
                       f"of lane 0 (events {[(c, e, g) for c, e, g in ev[:4]]})")
    env.keccak_job("shake256", rng.randbytes(300), 4, 200)
    await env.drain()
    env.log.info("parity events: %s", env.par.events[:10])
    env.finish()
