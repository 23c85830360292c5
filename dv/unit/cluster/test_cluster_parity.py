"""State-bank parity through the cluster: a flip injected on par_inj_i while a job absorbs is
reported on par_evt_o (corrected for one group, uncorrected for two, addr = the state lane)
and ends that job STATE_PARITY with no DATA; the other lane's job and later jobs are correct;
no event without injection."""

import cocotb

from cluster_env import ClusterEnv
from hce_codes import ST_STATE_PARITY


async def inject_into(env, victim, others, dbl, lane_idx, bit):
    env.submit([victim] + others)
    await env.loop.wait_for(lambda: victim.beats_sent >= 30, 200_000, f"{victim.label} running")
    victim.exp_status = ST_STATE_PARITY
    start = len(env.sb.par_events)
    env.sb.par_allow = True
    env.strobes.inj = (dbl, lane_idx, bit)
    await env.run([], what=f"parity in {victim.label}")
    env.sb.par_allow = False
    events = env.sb.par_events[start:]
    env.log.info("%s: par_evt_o events (cycle, corr, uncorr, addr) %s, status %s",
                 victim.label, events, victim.status)
    if not events:
        env.loop.error(f"{victim.label}: no par_evt_o after injection into lane {lane_idx}")
    for cyc, corr, uncorr, addr in events:
        if dbl and not uncorr:
            env.loop.error(f"{victim.label}: two-group flip reported corr={corr} "
                           f"uncorr={uncorr}")
        if not dbl and not corr:
            env.loop.error(f"{victim.label}: one-group flip reported corr={corr} "
                           f"uncorr={uncorr}")
        if addr != lane_idx:
            env.loop.error(f"{victim.label}: par_evt_o.addr {addr}, expected lane {lane_idx}")


@cocotb.test()
async def test_cluster_parity(dut):
    env = ClusterEnv(dut, seed=1908, job_gap_prob=0.0, early_prob=0.0)
    await env.start()
    mk = env.make_job
    await inject_into(env, mk("sha512", 3000), [], 0, 18, 5)
    await inject_into(env, mk("shake256", 4000, 64), [], 1, 7, 9)
    await env.run([mk("sha256", 300), mk("sha3_224", 200)], what="clean jobs")
    env.summary("parity")
    env.finish()
