"""State-bank parity through the cluster: a flip injected on par_inj_i while a job absorbs
(par_inj_i.bit_a = state-bank lane, bit_b = data bit, dbl = also bit_b ^ 32) is detected:
  - par_evt_o reports it (corr for one parity group, uncorr for both groups of a job lane) with
    addr = the state-bank lane index in error (the lowest lane index in error of the first
    reporting job lane, lane 0 first);
  - the job of the lane that owns the flipped half ends STATE_PARITY with no DATA, detail bits
    1:0 = the 32-bit halves in error and bit 15 set when one group was hit;
  - in a SHA-224/256 pair the lower half belongs to lane 0 and the upper half to lane 1: a flip
    in one half ends only that lane's job, and the other lane's job completes with every byte
    checked;
  - the jobs after it are correct, and no event is reported without an injection."""

import cocotb

from cluster_env import ClusterEnv
from hce_codes import ST_OK, ST_STATE_PARITY


async def inject_into(env, victim, others, dbl, lane_idx, bit, exp_detail, exp_corr):
    env.submit(others + [victim])
    await env.loop.wait_for(lambda: victim.beats_sent >= 30 and all(
        o.beats_sent >= 10 for o in others), 200_000, f"{victim.label} running")
    victim.exp_status = ST_STATE_PARITY
    victim.exp_detail = exp_detail
    # The specification defines detail bits 1:0 (halves in error) and 15 (one group) of a
    # STATE_PARITY status; the other bits are not specified and not checked.
    victim.detail_mask = 0x8003
    start = len(env.sb.par_events)
    env.sb.par_allow = True
    env.strobes.inj = (dbl, lane_idx, bit)
    await env.run([], what=f"parity in {victim.label}")
    env.sb.par_allow = False
    events = env.sb.par_events[start:]
    env.log.info("%s on lane %s: flip of state lane %d bit %d%s: par_evt_o (cycle, corr, "
                 "uncorr, addr) %s, status %s detail %s", victim.label, victim.lane, lane_idx,
                 bit, " and its other half" if dbl else "", events, victim.status,
                 None if victim.detail is None else hex(victim.detail))
    if not events:
        env.loop.error(f"{victim.label}: no par_evt_o after injection into lane {lane_idx}")
    for cyc, corr, uncorr, addr in events:
        if (corr, uncorr) != exp_corr:
            env.loop.error(f"{victim.label}: flip of lane {lane_idx} bit {bit} dbl {dbl} "
                           f"reported corr={corr} uncorr={uncorr}, expected "
                           f"corr={exp_corr[0]} uncorr={exp_corr[1]}")
        if addr != lane_idx:
            env.loop.error(f"{victim.label}: par_evt_o.addr {addr}, expected the state-bank "
                           f"lane {lane_idx}")
    for other in others:
        if other.status != ST_OK:
            env.loop.error(f"{other.label}: the other lane's job ended {other.status}")


@cocotb.test()
async def test_cluster_parity(dut):
    env = ClusterEnv(dut, seed=1908, job_gap_prob=0.0, early_prob=0.0, watchdog_cycles=200_000)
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
    await env.run([mk("sha256", 300), mk("sha256", 301), mk("sha3_224", 200),
                   mk("sha512", 129)], what="clean jobs")
    env.summary("parity")
    env.finish()
