"""State-bank parity through the cluster: a flip injected on par_inj_i while a job absorbs
(par_inj_i.bit_a = state-bank lane, bit_b = data bit, dbl = also bit_b ^ 32) is detected, and
par_inj_fired_o pulses once:
  - one parity group on a first attempt (retry clear): the job of the lane that owns the
    flipped half ends ST_RETRY with no DATA and no par_evt_o record; detail bits 1:0 = the
    half in error, 12:8 = the state-bank lane, 15 = one group;
  - both groups of a lane, or any group with retry set: ST_STATE_PARITY with that detail
    (bit 15 clear for two groups) and one par_evt_o record with uncorr set and addr = the
    state-bank lane;
  - in a SHA-224/256 pair the lower half belongs to lane 0 and the upper half to lane 1: a flip
    in one half ends only that lane's job, and the other lane's job completes with every byte
    checked;
  - the jobs after it are correct, and no event is reported without an injection."""

import cocotb

from cluster_env import ClusterEnv
from hce_codes import ST_OK, ST_RETRY, ST_STATE_PARITY
from tb_cycle_loop import reader


class FiredCounter:
    """Counts par_inj_fired_o pulses."""

    def __init__(self, dut):
        self.r = reader(dut.par_inj_fired_o)
        self.count = 0

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.r():
            self.count += 1


async def inject_into(env, victim, others, dbl, lane_idx, bit, exp_detail, exp_corr):
    """exp_corr (0, 1): STATE_PARITY with one uncorr event; (1, 0): one group, ST_RETRY
    without an event (or STATE_PARITY with an uncorr event when the job has retry set)."""
    env.submit(others + [victim])
    await env.loop.wait_for(lambda: victim.beats_sent >= 30 and all(
        o.beats_sent >= 10 for o in others), 200_000, f"{victim.label} running")
    single = exp_corr == (1, 0)
    retry_status = single and not victim.retry
    victim.exp_status = ST_RETRY if retry_status else ST_STATE_PARITY
    victim.exp_detail = exp_detail | (lane_idx << 8)
    if victim.retry:
        victim.exp_detail &= ~0x8000 if not single else 0xFFFF
    victim.detail_mask = 0x9F03
    start = len(env.sb.par_events)
    fired0 = env.fired.count
    env.sb.par_allow = True
    env.strobes.inj = (dbl, lane_idx, bit)
    await env.run([], what=f"parity in {victim.label}")
    env.sb.par_allow = False
    events = env.sb.par_events[start:]
    env.log.info("%s on lane %s: flip of state lane %d bit %d%s: par_evt_o (cycle, corr, "
                 "uncorr, addr) %s, status %s detail %s", victim.label, victim.lane, lane_idx,
                 bit, " and its other half" if dbl else "", events, victim.status,
                 None if victim.detail is None else hex(victim.detail))
    if env.fired.count - fired0 != 1:
        env.loop.error(f"{victim.label}: {env.fired.count - fired0} par_inj_fired_o pulses, "
                       f"expected 1")
    if retry_status:
        if events:
            env.loop.error(f"{victim.label}: par_evt_o {events} for a job that ends ST_RETRY")
    elif len(events) != 1:
        env.loop.error(f"{victim.label}: {len(events)} par_evt_o records, expected one")
    for cyc, corr, uncorr, addr in events:
        if (corr, uncorr) != (0, 1):
            env.loop.error(f"{victim.label}: flip of lane {lane_idx} bit {bit} dbl {dbl} "
                           f"reported corr={corr} uncorr={uncorr}, expected uncorr only")
        if addr != lane_idx:
            env.loop.error(f"{victim.label}: par_evt_o.addr {addr}, expected the state-bank "
                           f"lane {lane_idx}")
    for other in others:
        if other.status != ST_OK:
            env.loop.error(f"{other.label}: the other lane's job ended {other.status}")


@cocotb.test()
async def test_cluster_parity(dut):
    env = ClusterEnv(dut, seed=1908, job_gap_prob=0.0, early_prob=0.0, watchdog_cycles=300_000)
    env.fired = env.loop.add(FiredCounter(dut))
    await env.start()
    mk = env.make_job
    # 64-bit SHA-2: working variable c (lane 18), one half; Keccak: lane 7, both halves.
    await inject_into(env, mk("sha512", 3000), [], 0, 18, 5, 0x8001, (1, 0))
    await inject_into(env, mk("shake256", 4000, 64), [], 1, 7, 9, 0x0003, (0, 1))
    # Keccak lane 22, upper half only; SHA-512 schedule word lane 9, upper half.
    await inject_into(env, mk("sha3_384", 3000), [], 0, 22, 50, 0x8002, (1, 0))
    await inject_into(env, mk("sha384", 3000), [], 0, 9, 63, 0x8002, (1, 0))
    # SHA-224/256 pair: the upper half (lane 1's job) of working variable e (lane 20), then
    # the lower half (lane 0's job) of schedule word lane 3; the other lane completes.
    for victim_lane, state_lane, bit in ((1, 20, 40), (0, 3, 7)):
        victim = mk("sha256", 3000)
        other = mk("sha224", 3500)
        victim.force_lane = victim_lane
        other.force_lane = 1 - victim_lane
        await inject_into(env, victim, [other], 0, state_lane, bit,
                          0x8000 | (1 << (bit // 32)), (1, 0))
    # The same single-group flips on the retry attempt: STATE_PARITY and an event.
    await inject_into(env, mk("sha512", 3000, retry=1), [], 0, 18, 5, 0x8001, (1, 0))
    await inject_into(env, mk("sha3_384", 3000, retry=1), [], 0, 22, 50, 0x8002, (1, 0))
    await env.run([mk("sha256", 300), mk("sha256", 301), mk("sha3_224", 200),
                   mk("sha512", 129)], what="clean jobs")
    env.summary("parity")
    env.finish()
