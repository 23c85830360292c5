"""Save port extensions for sessions: block-buffer words read back through st_rd_bb_i as the
padding unit wrote them (64-bit words at 0..20, SHA-224/256 schedule-word pairs of one half at
BB_PAIR_BASE + k); the Keccak save check st_chk_i reports a flipped lane only in the group of
lanes it names (0..20 or 21..24), once, with the lane index; a held lane read again (a second
check, then the round 0 of a CORE_PERMUTE) does not report the same upset again, while a rewrite
clears that mark (a new flip is reported); a save read checks nothing;
par_inj_fired_o pulses once per injection, one cycle after the write that stored the flip."""

import cocotb

from core_env import CoreEnv
from tb_cycle_loop import reader

BB_PAIR_BASE = 24


class Fired:
    def __init__(self, dut):
        self.r = reader(dut.par_inj_fired_o)
        self.cycles = []

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.r():
            self.cycles.append(cycle)


@cocotb.test()
async def test_core_save_bb(dut):
    env = CoreEnv(dut, seed=4242)
    fired = env.loop.add(Fired(dut))
    await env.start()
    rng = env.rng
    err = env.loop.error

    def expect(what, exp):
        def cb(data):
            if data != exp:
                err(f"{what}: read {data:#018x}, expected {exp:#018x}")
        return cb

    # 64-bit words: every index, both halves.
    words = [rng.getrandbits(64) for _ in range(21)]
    for i, w in enumerate(words):
        env.seq.add(("bb", i, 0b11, w))
    for i, w in enumerate(words):
        env.seq.add(("st_rd_bb", i, 0, expect(f"buffer word {i}", w)))
    # SHA-224/256 pairs into each half; the other half keeps its words.
    for half in (0, 1):
        pairs = [rng.getrandbits(64) for _ in range(8)]
        for k, p in enumerate(pairs):
            env.seq.add(("bb", BB_PAIR_BASE + k, 1 << half, p))
        for k, p in enumerate(pairs):
            env.seq.add(("st_rd_bb", BB_PAIR_BASE + k, half, expect(f"pair {k} half {half}", p)))
            # Word 2k: the written half from the pair, the other half as before.
            if half:
                exp = (p & 0xFFFF_FFFF) << 32 | (words[2 * k] & 0xFFFF_FFFF)
            else:
                exp = (words[2 * k] & ~0xFFFF_FFFF) | (p & 0xFFFF_FFFF)
            env.seq.add(("st_rd_bb", 2 * k, 0, expect(f"word {2 * k} after pairs", exp)))
        for k, p in enumerate(pairs):
            for j, part in ((2 * k, p & 0xFFFF_FFFF), (2 * k + 1, p >> 32)):
                m = 0xFFFF_FFFF << 32 * half
                words[j] = (words[j] & ~m) | (part << 32 * half)
    await env.drain()

    # Keccak save check: flip lane 22 (restore write with the injection armed).
    env.init("shake128", 0b01)
    env.seq.add(("wait_idle",))
    st = [rng.getrandbits(64) for _ in range(25)]
    for i in range(25):
        env.seq.add(("st_wr", i, 0b11, st[i]))
    await env.drain()
    env.par.allow = True
    for lane_idx, bit in ((22, 9), (3, 40)):
        start = len(env.par.events)
        f0 = len(fired.cycles)
        env.seq.add(("st_wr_inj", lane_idx, st[lane_idx], bit))
        env.seq.add(("delay", 3))
        # A save read of the lane and a check of the other group report nothing.
        env.seq.add(("st_rd", lane_idx, lambda d: None))
        env.seq.add(("st_chk", 0b01 if lane_idx >= 21 else 0b10))
        env.seq.add(("delay", 4))
        env.seq.add(("call", lambda c, s=start: env.par.events[s:] and
                     err(f"report before the check of the lane's group: "
                         f"{env.par.events[s:]}")))
        env.seq.add(("st_chk", 0b10 if lane_idx >= 21 else 0b01))
        env.seq.add(("delay", 4))
        await env.drain()
        ev = env.par.events[start:]
        grp = 1 << (bit // 32)
        if len(ev) != 1 or ev[0][1] != 1 or ev[0][2] != grp:
            err(f"lane {lane_idx}: reports {ev}, expected one of lane 0, group {grp:#b}")
        if len(fired.cycles) - f0 != 1:
            err(f"lane {lane_idx}: {len(fired.cycles) - f0} par_inj_fired_o pulses")
        env.seq.add(("st_wr", lane_idx, 0b11, st[lane_idx]))  # rewrite: parity good again
        await env.drain()
    # One upset of a held lane, read by two checks and the next permutation's round 0: one
    # report (the cluster would count a second one as a second group).
    start = len(env.par.events)
    env.seq.add(("st_wr_inj", 5, st[5], 3))
    env.seq.add(("delay", 3))
    env.seq.add(("st_chk", 0b01))
    env.seq.add(("delay", 4))
    env.seq.add(("st_chk", 0b11))
    env.seq.add(("delay", 4))
    env.permute()
    env.seq.add(("wait_idle",))
    env.seq.add(("delay", 4))
    await env.drain()
    ev = env.par.events[start:]
    if len(ev) != 1 or ev[0][1] != 1 or ev[0][2] != 0b01:
        err(f"held lane 5 read three times: reports {ev}, expected one of lane 0, group 0b01")
    # A write clears the mark: a flip of the rewritten value is a new upset and is reported.
    for i in range(25):
        env.seq.add(("st_wr", i, 0b11, st[i]))
    for rnd in range(2):
        start = len(env.par.events)
        env.seq.add(("st_wr_inj", 7, st[7], 45))
        env.seq.add(("delay", 3))
        env.seq.add(("st_chk", 0b01))
        env.seq.add(("delay", 4))
        env.seq.add(("st_chk", 0b01))
        env.seq.add(("delay", 4))
        await env.drain()
        ev = env.par.events[start:]
        if len(ev) != 1 or ev[0][1] != 1 or ev[0][2] != 0b10:
            err(f"lane 7, flip {rnd} after a rewrite: reports {ev}, expected one of lane 0, "
                f"group 0b10")
    env.seq.add(("st_wr", 7, 0b11, st[7]))
    await env.drain()
    env.par.allow = False
    env.clear()
    env.seq.add(("wait_idle",))
    await env.drain()
    env.finish()
