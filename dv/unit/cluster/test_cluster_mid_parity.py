"""Midstate parity through the cluster (cluster page, Midstate check): mid_inj_i is held armed
until mid_inj_fired_o (bit_a = midstate word, bit_b = data bit, dbl = also bit_b ^ 32), so the
flip lands on the word's next midstate restore write: the CHAIN job's first restore, and with a
second shot the restore of the reload.

  - one group: the next PASS_INIT_MID pass is taken as a restore (reload), the job completes
    with every byte checked against hashlib, one mid_evt_o record with corr and addr = word;
  - a second error in the same job (the flip lands again on the reload): ST_STATE_PARITY,
    detail bits 1:0 = the half, 12:8 = the word, 14 set (never ST_RETRY), no DATA; records corr
    then uncorr;
  - two groups (double into SHA-512 or SHAKE256): ST_STATE_PARITY with both halves, one uncorr
    record;
  - a double into a SHA-224/256 word on lane 1: only the lane's half is stored (one group); every
    CHAIN step after the first is a bb_patch step (direct feedback), which reloads like any
    other (its CORE_INIT patches the block from the previous digest before the restore writes
    H): the job completes with one corr record, on a retried attempt too (retry set); with a
    second shot on the reload, ST_STATE_PARITY with corr then uncorr records (never ST_RETRY);
  - a clean chain afterwards: no record."""

import cocotb

from cluster_env import ClusterEnv
from cluster_job import FEAT_CHAIN
from hce_codes import ST_OK, ST_STATE_PARITY
from tb_cycle_loop import reader
from test_cluster_chain import make_chain

DET_MID = 1 << 14


class MidInjector:
    """Holds mid_inj_i.arm high until mid_inj_fired_o, then low for one cycle; `shots` fires."""

    def __init__(self, dut):
        self.dut = dut
        self.r_fired = reader(dut.mid_inj_fired_o)
        self.shots = 0
        self.cfg = (0, 0, 0)
        self.armed = False
        self.gap = False
        self.fired = 0

    def reset(self):
        self.dut.mid_inj_arm_i.value = 0
        self.armed = False
        self.gap = False

    def drive(self, cycle):
        if self.gap:
            self.dut.mid_inj_arm_i.value = 0
            self.gap = False
        elif self.shots > 0 and not self.armed:
            dbl, bit_a, bit_b = self.cfg
            self.dut.mid_inj_dbl_i.value = dbl
            self.dut.mid_inj_bit_a_i.value = bit_a
            self.dut.mid_inj_bit_b_i.value = bit_b
            self.dut.mid_inj_arm_i.value = 1
            self.armed = True

    def sample(self, cycle):
        if self.r_fired():
            self.fired += 1
            if self.armed:
                self.armed = False
                self.shots -= 1
                self.gap = True


class MidEvents:
    def __init__(self, dut):
        self.r_corr = reader(dut.mid_evt_corr_o)
        self.r_uncorr = reader(dut.mid_evt_uncorr_o)
        self.r_addr = reader(dut.mid_evt_addr_o)
        self.events = []

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        corr, uncorr = self.r_corr(), self.r_uncorr()
        if corr or uncorr:
            self.events.append((corr, uncorr, self.r_addr()))


async def row(env, what, alg, slot, shots, dbl, word, bit, lane, exp_status, exp_events,
              exp_detail=None, retry=0):
    pre, job = make_chain(env, alg, slot=slot, steps=6, prefix_blocks=1, label=what)
    job.retry = retry
    if lane is not None:
        pre.force_lane = job.force_lane = lane
    await env.run([pre], what=f"{what}: prefix")
    env.minj.cfg = (dbl, word, bit)
    env.minj.shots = shots
    ev0 = len(env.mev.events)
    fired0 = env.minj.fired
    if exp_status != ST_OK:
        job.exp_status = exp_status
        job.exp_detail = exp_detail
        job.detail_mask = 0xFFFF
    await env.run([job], what=what)
    env.minj.shots = 0
    events = env.mev.events[ev0:]
    env.log.info("%s: status %s detail %s, mid_evt_o %s, %d fired", what, job.status,
                 None if job.detail is None else hex(job.detail), events,
                 env.minj.fired - fired0)
    if env.minj.fired - fired0 != shots:
        env.loop.error(f"{what}: {env.minj.fired - fired0} mid_inj_fired_o pulses, {shots} "
                       f"expected")
    if events != exp_events:
        env.loop.error(f"{what}: mid_evt_o records (corr, uncorr, addr) {events}, "
                       f"{exp_events} expected")


@cocotb.test()
async def test_cluster_mid_parity(dut):
    env = ClusterEnv(dut, seed=5151, watchdog_cycles=2_000_000)
    await env.start()
    if not int(dut.features_o.value) & FEAT_CHAIN:
        env.loop.fatal("build without CHAIN: run make full")
    env.minj = env.loop.add(MidInjector(dut))
    env.mev = env.loop.add(MidEvents(dut))
    await row(env, "SHAKE256 single, reload", "shake256", 1, 1, 0, 12, 5, None, ST_OK,
              [(1, 0, 12)])
    await row(env, "SHA-512 single twice, STATE_PARITY", "sha512", 2, 2, 0, 3, 40, None,
              ST_STATE_PARITY, [(1, 0, 3), (0, 1, 3)], 0b10 | (3 << 8) | DET_MID)
    await row(env, "SHAKE256 double, STATE_PARITY", "shake256", 3, 1, 1, 20, 9, None,
              ST_STATE_PARITY, [(0, 1, 20)], 0b11 | (20 << 8) | DET_MID)
    await row(env, "SHA-256 lane 1 double, patch step reload", "sha256", 4, 1, 1, 2, 7, 1,
              ST_OK, [(1, 0, 2)])
    await row(env, "SHA-256 lane 1 double, patch step reload on a retry", "sha256", 6, 1, 1, 2,
              7, 1, ST_OK, [(1, 0, 2)], retry=1)
    await row(env, "SHA-256 lane 0 single twice, STATE_PARITY", "sha256", 7, 2, 0, 5, 3, 0,
              ST_STATE_PARITY, [(1, 0, 5), (0, 1, 5)], 0b01 | (5 << 8) | DET_MID)
    await row(env, "SHA-512 clean", "sha512", 5, 0, 0, 0, 0, None, ST_OK, [])
    env.finish()
