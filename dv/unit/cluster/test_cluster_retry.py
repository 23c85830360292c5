"""Parity-retry status rule and the parity checks that only the digest copy or the save sees,
with flips timed from the core's round counter (observation of internal nets only; expected
values never come from the design):
  - a Keccak flip stored by the last round of the final block is found only when the digest
    is copied for output: the job ends ST_RETRY before its first DATA word (SHA3-256, SHAKE256
    one-shot; both halves: ST_STATE_PARITY and one uncorr event, no DATA word);
  - a flip of state lane 21..24 by the last round before an XOF LAST part's digest is found by
    the save's check: ST_RETRY after the output (rewound by the write DMA), nothing written to
    the slot; the session continues from the earlier saved part;
  - the same digest-copy flip when the XOF output spans more than one rate block: the
    PERMUTE queued behind the copy starts one cycle later and its round 0 reads the held lane
    again before the kill reaches the core; the core reports the upset once, so the job still
    ends ST_RETRY with no event (SHAKE128 one block and four blocks, SHAKE256 three blocks);
  - two single-group flips two cycles apart in one SHA-512 attempt: the second report arrives
    after the kill and still counts: ST_STATE_PARITY, detail bit 15 clear, one uncorr event
    naming the first lane;
  - par_inj_fired_o pulses once per injection."""

import cocotb

from cluster_env import ClusterEnv, CoreProbe
from hce_codes import CORE_DIGEST, ST_OK, ST_RETRY, ST_STATE_PARITY
from sessions import check_ctx_traffic, session_parts
from tb_cycle_loop import reader

PH_SHA_ROUND = 2
PH_KEC_ROUND = 3


class InjTimer:
    """Drives par_inj_i from a trigger on the core's phase and round counter: when cond(phase,
    cnt, op of the queued core command) holds, the injections of the plan are pulsed at their cycle offsets
    (one-cycle arm pulses). Counts par_inj_fired_o."""

    def __init__(self, dut):
        top = dut.u_cluster
        self.dut = dut
        self.r_phase = reader(top.u_core.u_ctrl.phase_q)
        self.r_cnt = reader(top.u_core.u_ctrl.cnt_q)
        self.r_pend_valid = reader(top.u_core.u_ctrl.pend_valid_q)
        self.r_pend = reader(top.u_core.u_ctrl.pend_q)
        self.r_fired = reader(dut.par_inj_fired_o)
        self.cond = None
        self.plan = []
        self.start = None
        self.fired = 0
        self._on = False

    def reset(self):
        self.cond = None
        self.start = None

    def arm(self, cond, plan):
        self.cond = cond
        self.plan = plan
        self.start = None

    def drive(self, cycle):
        dut = self.dut
        if self._on:
            dut.par_inj_arm_i.value = 0
            self._on = False
        if self.start is None:
            return
        for off, dbl, a, b in self.plan:
            if cycle == self.start + off:
                dut.par_inj_dbl_i.value = dbl
                dut.par_inj_bit_a_i.value = a
                dut.par_inj_bit_b_i.value = b
                dut.par_inj_arm_i.value = 1
                self._on = True
        if cycle > self.start + max(p[0] for p in self.plan):
            self.start = None

    def sample(self, cycle):
        if self.r_fired():
            self.fired += 1
        if self.cond is not None and self.start is None and \
                self.cond(self.r_phase(), self.r_cnt(),
                          self.r_pend() >> CoreProbe.OP_LSB & 7 if self.r_pend_valid() else None):
            self.cond = None
            self.start = cycle + 1


def last_round_of_final_block(phase, cnt, pend_op):
    # The flip is stored by the write of round 23, the last of the final block: the core runs
    # round 22 now with the CORE_DIGEST queued behind the block.
    return pend_op == CORE_DIGEST and phase == PH_KEC_ROUND and cnt == 22


async def expect(env, jobs, victim, status, detail, mask, events, what, fired=1):
    start = len(env.sb.par_events)
    f0 = env.timer.fired
    victim.exp_status = status
    victim.exp_detail = detail
    victim.detail_mask = mask
    env.sb.par_allow = events > 0
    await env.run(jobs, what=what)
    env.sb.par_allow = False
    ev = env.sb.par_events[start:]
    env.log.info("%s: status %s detail %s events %s", what, victim.status,
                 None if victim.detail is None else hex(victim.detail), ev)
    if len(ev) != events or any((c, u) != (0, 1) for _, c, u, _ in ev):
        env.loop.error(f"{what}: par_evt_o records {ev}, expected {events} uncorr")
    if env.timer.fired - f0 != fired:
        env.loop.error(f"{what}: {env.timer.fired - f0} par_inj_fired_o pulses, "
                       f"expected {fired}")
    return ev


@cocotb.test()
async def test_cluster_retry(dut):
    env = ClusterEnv(dut, seed=3117, job_gap_prob=0.0, early_prob=0.0,
                     watchdog_cycles=400_000)
    env.timer = env.loop.add(InjTimer(dut))
    await env.start()
    mk = env.make_job

    # Digest copy: one group -> RETRY before any DATA word; both groups -> STATE_PARITY.
    for alg, lane_idx, bit in (("sha3_256", 5, 3), ("shake256", 20, 40), ("sha3_512", 0, 63)):
        victim = mk(alg, 300)
        env.timer.arm(last_round_of_final_block, [(0, 0, lane_idx, bit)])
        await expect(env, [victim], victim, ST_RETRY,
                     0x8000 | (lane_idx << 8) | (1 << (bit // 32)), 0x9F03, 0,
                     f"{alg}: digest-copy flip of lane {lane_idx}")
        # The report must end the job before its first DATA word (no output to rewind).
        if victim.data_words:
            env.loop.error(f"{victim.label}: {victim.data_words} DATA words of a digest with "
                           f"a parity error")
        victim = mk(alg, 200)
        env.timer.arm(last_round_of_final_block, [(0, 1, lane_idx, bit)])
        ev = await expect(env, [victim], victim, ST_STATE_PARITY, (lane_idx << 8) | 3, 0x9F03,
                          1, f"{alg}: digest-copy flip of both halves of lane {lane_idx}")
        if ev and ev[0][3] != lane_idx:
            env.loop.error(f"par_evt_o.addr {ev[0][3]}, expected {lane_idx}")

    # Save check: lane 22 is not copied for output; the save finds it before writing.
    parts = session_parts("shake128", [env.rng.randbytes(100), env.rng.randbytes(90)], 50,
                          (30,), slot=9, lane=0)
    await env.run(parts[:1], what="first part")
    check_ctx_traffic(env, parts[0])
    last = parts[1]
    env.timer.arm(last_round_of_final_block, [(0, 0, 22, 7)])
    await expect(env, [last], last, ST_RETRY, 0x8000 | (22 << 8) | 1, 0x9F03, 0,
                 "shake128 LAST part: flip of lane 22 found by the save check")
    check_ctx_traffic(env, last)
    # The retry of the part (retry set) and the squeeze after it complete from the slot.
    again = session_parts("shake128", [parts[0].msg, last.msg], 50, (30,), slot=9, lane=0)
    again[1].retry = 1
    again[1].after = None
    await env.run(again[1:], what="retried LAST part and its squeeze")
    for j in again[1:]:
        check_ctx_traffic(env, j)
        if j.status != ST_OK:
            env.loop.error(f"{j.label}: {j.status} after the retry")

    # Digest-copy flip with more output to come: the queued PERMUTE's round 0 reads the held
    # lane again one cycle after the copy; one upset is still one report.
    for alg, out_len, lane_idx, bit in (("shake128", 100, 5, 3), ("shake128", 400, 5, 3),
                                        ("shake256", 300, 16, 40)):
        victim = mk(alg, 300, out_len=out_len)
        env.timer.arm(last_round_of_final_block, [(0, 0, lane_idx, bit)])
        await expect(env, [victim], victim, ST_RETRY,
                     0x8000 | (lane_idx << 8) | (1 << (bit // 32)), 0x9F03, 0,
                     f"{alg}, {out_len}-byte output: digest-copy flip of lane {lane_idx}")

    # Two single-group reports in one attempt (the second after the kill).
    victim = mk("sha512", 2000)

    def mid_rounds(phase, cnt, pend_op):
        return phase == PH_SHA_ROUND and cnt == 30

    env.timer.arm(mid_rounds, [(0, 0, 3, 1), (2, 0, 9, 2)])
    ev = await expect(env, [victim], victim, ST_STATE_PARITY, (3 << 8) | 1, 0x9F03, 1,
                      "sha512: two single-group flips in one attempt", fired=2)
    if ev and ev[0][3] != 3:
        env.loop.error(f"par_evt_o.addr {ev[0][3]}, expected the first report's lane 3")
    await env.run([mk("sha3_256", 100), mk("sha512", 300)], what="clean jobs")
    env.summary("retry")
    env.finish()
