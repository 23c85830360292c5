"""Idle clock gating of the cluster (cluster page, Idle clock gating), from the specification:
  - after reset and the node-stack sweep an idle cluster is gated (cg_gated_o high every cycle);
  - wake-up: a job offered to a gated cluster is taken at the first edge (offer to accept 0
    cycles, the same as with cg_disable_i set), and its digest is right;
  - cg_disable_i keeps the clock running (cg_gated_o never high);
  - an armed state-bank injection keeps the clock running while the arm is high and one cycle
    after it falls; held over a job it fires once and the job ends ST_RETRY (one group);
  - an armed node-stack injection keeps the clock running as well;
  - light load (one short job every 2,000 cycles): the share of gated cycles is printed (INFO);
every digest is checked by the scoreboard, and the bound cluster checker (on the free-running
clock) runs throughout."""

import cocotb

from cluster_env import ClusterEnv
from hce_codes import ST_RETRY
from tb_cycle_loop import reader


class GateProbe:
    """Counts gated cycles, and the offer and accept cycles of jobs."""

    def __init__(self, dut):
        self.r_gated = reader(dut.cg_gated_o)
        self.r_valid = reader(dut.job_valid_i)
        self.r_ready = reader(dut.job_ready_o)
        self.r_fired = reader(dut.par_inj_fired_o)
        self.gated = 0
        self.cycles = 0
        self.last_gated = False
        self.offer = None  # cycle the pending offer was first seen
        self.latency = []  # (offer cycle, accept cycle, gated in the cycle before the offer)
        self.fired = 0
        self.prev_gated = False

    def reset(self):
        self.offer = None

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        g = self.r_gated()
        self.cycles += 1
        self.gated += g
        valid = self.r_valid()
        if valid and self.offer is None:
            self.offer = (cycle, self.prev_gated)
        if valid and self.r_ready():
            self.latency.append((self.offer[0], cycle, self.offer[1]))
            self.offer = None
        self.fired += self.r_fired()
        self.prev_gated = bool(g)
        self.last_gated = bool(g)


async def gated_run(env, probe, cycles):
    """Cycles of the next `cycles` in which the edge was gated."""
    g0 = probe.gated
    await env.loop.cycles(cycles)
    return probe.gated - g0


@cocotb.test()
async def test_cluster_clkgate(dut):
    env = ClusterEnv(dut, seed=2121, job_gap_prob=0.0, early_prob=0.0, out_ready_prob=1.0)
    probe = env.loop.add(GateProbe(dut))
    await env.start()
    mk = env.make_job
    # Node-stack sweep (512 cycles after reset), then idle: gated.
    await env.loop.cycles(600)
    n = await gated_run(env, probe, 100)
    if n != 100:
        env.loop.error(f"idle cluster after the node-stack sweep: {n} of 100 cycles gated")
    # Wake-up latency: offer while gated, then with the gate disabled.
    lat = {}
    for disable in (0, 1):
        dut.cg_disable_i.value = disable
        await env.loop.cycles(20)
        if disable:
            n = await gated_run(env, probe, 50)
            if n:
                env.loop.error(f"cg_disable_i set: {n} of 50 cycles gated")
        first = len(probe.latency)
        await env.run([mk("sha256", 100)], what=f"SHA-256 job, gate disable {disable}")
        offer, accept, was_gated = probe.latency[first]
        lat[disable] = accept - offer
        if not disable and not was_gated:
            env.loop.error("the job was not offered to a gated cluster")
        await env.loop.cycles(20)
    env.log.info("wake-up: offer to accept %d cycles from a gated cluster, %d with the gate "
                 "disabled", lat[0], lat[1])
    if lat[0] != 0 or lat[1] != 0:
        env.loop.error(f"offer to accept {lat[0]} cycles gated / {lat[1]} disabled, expected 0")
    dut.cg_disable_i.value = 0
    await env.loop.cycles(10)
    # An armed state-bank injection keeps the clock on; it falls: gated again after one cycle.
    dut.par_inj_dbl_i.value = 0
    dut.par_inj_bit_a_i.value = 16
    dut.par_inj_bit_b_i.value = 3
    dut.par_inj_arm_i.value = 1
    n = await gated_run(env, probe, 50)
    if n:
        env.loop.error(f"armed state-bank injection: {n} of 50 cycles gated")
    dut.par_inj_arm_i.value = 0
    await env.loop.cycles(3)
    n = await gated_run(env, probe, 20)
    if n != 20:
        env.loop.error(f"after the arm fell: {n} of 20 cycles gated")
    # Held over a job: fires once, the job ends ST_RETRY (a, lower half: one group).
    fired0 = probe.fired
    victim = mk("sha512", 300)
    victim.force_lane = 0
    victim.exp_status = ST_RETRY
    victim.exp_detail = 0x8001 | (16 << 8)
    victim.detail_mask = 0x9F03
    env.sb.par_allow = True
    dut.par_inj_arm_i.value = 1
    await env.loop.cycles(5)
    await env.run([victim], what="SHA-512 job with an armed injection")
    dut.par_inj_arm_i.value = 0
    env.sb.par_allow = False
    if probe.fired - fired0 != 1:
        env.loop.error(f"armed injection over a job: {probe.fired - fired0} par_inj_fired_o "
                       f"pulses, expected 1")
    await env.loop.cycles(20)
    # Node-stack injection arm.
    dut.stack_inj_bit_a_i.value = 1
    dut.stack_inj_arm_i.value = 1
    n = await gated_run(env, probe, 50)
    if n:
        env.loop.error(f"armed node-stack injection: {n} of 50 cycles gated")
    dut.stack_inj_arm_i.value = 0
    await env.loop.cycles(20)
    # Light load: a short job every 2,000 cycles on alternating algorithms.
    algs = ("sha256", "sha512", "sha3_256", "shake128")
    g0, c0 = probe.gated, probe.cycles
    for k in range(8):
        t0 = env.loop.cycle
        alg = algs[k % len(algs)]
        await env.run([mk(alg, 200, 64 if alg == "shake128" else None)],
                      what=f"light-load job {k}")
        await env.loop.cycles(max(0, t0 + 2000 - env.loop.cycle))
    share = (probe.gated - g0) / (probe.cycles - c0)
    env.log.info("INFO light load (one 200-byte job every 2,000 cycles): %.1f %% of %d cycles "
                 "gated", 100 * share, probe.cycles - c0)
    env.summary("clkgate")
    env.finish()
