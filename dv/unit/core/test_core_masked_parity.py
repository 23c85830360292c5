"""Share-bank parity of masked Keccak (make MASKED=1): during a masked SHAKE256 job a flip
injected into share bank 1 (shr_inj_i) and one into share bank 0 (par_inj_i) are each reported
on par_err_o for lane 0 with the right groups, shr_inj_fired_o pulses for the share-1
injection, no report comes without injection, and after CORE_CLEAR masked jobs run clean."""

import cocotb

import hce_hash_model as model
from masked_env import MaskedCoreEnv


async def inject(env, step, what):
    env.par.allow = True
    start = len(env.par.events)
    env.next_masked = True
    env.init("shake256", 0b01)
    blks = model.keccak_blocks("shake256", env.rng.randbytes(500))
    for i, blk in enumerate(blks):
        env.block("shake256", {0: blk})
        if i == 1:
            env.seq.add(("wait_taken", env.blocks_issued))
            env.seq.add(("delay", 9))
            # The banks of a masked job are written only in L and C cycles, and a flip lands on
            # a write while arm is high: arm for three cycles (it fires once per arm).
            for _ in range(3):
                env.seq.add(step)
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


class FireCount:
    def __init__(self, dut):
        self.dut = dut
        self.count = 0

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if int(self.dut.shr_inj_fired_o.value):
            self.count += 1


@cocotb.test()
async def test_core_masked_parity(dut):
    env = MaskedCoreEnv(dut, seed=626)
    await env.start()
    fired = env.loop.add(FireCount(dut))
    rng = env.rng
    env.keccak_job("shake256", rng.randbytes(300), 1, 100)
    await env.drain()
    # Share 1, single flip of bit 40 of lane 12: lane 0, upper group.
    ev = await inject(env, ("shr_inj", 0, 12, 40), "share-1 single flip")
    if fired.count != 1:
        env.loop.error(f"share-1 injection: shr_inj_fired_o pulsed {fired.count} times")
    if ev and not any(grp & 0b10 for _, _, grp in ev):
        env.loop.error(f"share-1 flip of bit 40: par_grp_o never names the upper group {ev}")
    for _, err, _ in ev:
        if err & 0b10:
            env.loop.error(f"share-1 flip: par_err_o={err:#b} names lane 1")
    # Share 0 in a masked job, double flip (bits 3 and 35 of lane 20): both groups.
    ev = await inject(env, ("inj", 1, 20, 3), "share-0 double flip")
    if ev and not any((grp & 0b11) == 0b11 for _, _, grp in ev):
        env.loop.error(f"share-0 double flip: par_grp_o never names both groups {ev}")
    env.keccak_job("shake256", rng.randbytes(300), 2, 100)
    env.kmac_job(256, rng.randbytes(32), rng.randbytes(100), 3, 32)
    await env.drain()
    env.finish()
