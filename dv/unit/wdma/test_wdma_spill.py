"""Spill bursts on the write path: 60 % of the jobs send one to four spill bursts (header word
with the 64-byte aligned scratch address and a random core, then eight spill words) between
their data bursts, beside jobs with data only, under AW/W backpressure and random B latency,
first with OKAY responses, then with SLVERR/DECERR on 15 % of the spill bursts and 5 % of the
data bursts. The environment checks every spill burst (one AW at its header's address with
AWID {IDC_SPILL, core}, 64 bytes, all strobes, its bytes), at most SPILL_PER_CORE spill bursts
of a core in flight, the job's record after every data and spill BRESP of the job, WRITE_BUS
for a job with any failed spill or data write, out_bytes and the destination without spill
bytes, and spill_done_cnt_o per core against the spill BRESPs given on the port.

test_wdma_spill_park: up to ten spill bursts per job and BRESP latency 150-220 cycles, so a
core's spill room (SPILL_PER_CORE bursts in flight) runs out: the same checks, more than two
spill bursts of one core in flight, and data AWs issued while a spill burst waits in the spill
park (a spill burst waiting for room no longer holds the later AWs).

test_wdma_spill_two_cores: only cores 0 and 1 spill: every eighth job sends ten spill bursts
and no data, of cores 0 and 1 in turn, back to back, beside data-only jobs of up to 2 KiB, BRESP
latency 300-400, so both cores run out of room at once: the same checks, the parks of both
cores occupied at once, data bursts at the closed-burst head and data AWs issued meanwhile, and
a spill burst that neither issues nor parks at the closed-burst head (holding the AWs behind
it) waits only for the W FIFO to reach its first beat or for a filling park. The words are sent
as the output arbiter sends them, with its spill credit: a core's spill burst starts only while
fewer than SPILL_CREDITS (in flight and parked) of its bursts wait for their BRESP by
spill_ret_gray_o, so a spill burst never waits at the head behind its own core's parked burst
(that wait, the one the parks left, is counted and must be zero), and the credit is seen to hold
bursts back. spill_ret_gray_o is checked every cycle against the spill BRESPs taken (the Gray
code of their count, one bit changing per BRESP)."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb_wdma import SPILL_PER_CORE, ST_WRITE_BUS, WdmaEnv, small_config


def length_fn(rng):
    return rng.choice([0, rng.randint(1, 64), rng.randint(1, 700)])


async def run_phase(dut, seed, spill_err_p, data_err_p, lat=(2, 60), spill_max=4):
    env = WdmaEnv(dut, seed=seed, aw_ready_p=0.7, w_ready_p=0.8, lat=lat,
                  data_err_p=data_err_p, spill_err_p=spill_err_p)
    await env.start()
    env.plan_jobs(40 if small_config() else 100, length_fn, spill_p=0.6, spill_max=spill_max)
    await env.run(max_cycles=400_000)
    n_sp = sum(len(j.spills) for j in env.jobs)
    wbus = sum(1 for j in env.jobs if j.write_err)
    dut._log.info("spill_err_p %.2f: jobs %d, spill bursts %d (port %d, failed %d), jobs with "
                  "a failed write %d, spill BRESPs per core %s, cycles %d", spill_err_p,
                  len(env.jobs), n_sp, env.axi.spill_bursts, env.axi.spill_errs, wbus,
                  env.axi.spill_b, env.cycle)
    assert env.axi.spill_bursts == n_sp and n_sp > 40
    assert all(b > 0 for b in env.axi.spill_b), "a core saw no spill burst"
    if spill_err_p:
        assert env.axi.spill_errs > 0
        assert sum(1 for r in env.got["rec"] if r[0] == ST_WRITE_BUS) == wbus
    return env


@cocotb.test()
async def test_wdma_spill(dut):
    await run_phase(dut, 0x5EED_0110, 0.0, 0.0)


@cocotb.test()
async def test_wdma_spill_err(dut):
    await run_phase(dut, 0x5EED_0111, 0.15, 0.05)


class _ParkProbe:
    """Counts data AWs issued while a spill burst waits in the write DMA's spill park, and the
    most spill bursts of one core in flight."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.passed = 0
        self.parked_cycles = 0
        self.max_out = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            await ReadOnly()
            self.max_out = max(self.max_out, max(self.env.axi.spill_out))
            if not int(d.u_wdma.park_valid_q.value):  # any core's park
                continue
            self.parked_cycles += 1
            if int(d.m_axi_awvalid_o.value) and int(d.m_axi_awready_i.value) and \
                    (int(d.m_axi_awid_o.value) >> 4) == 0:
                self.passed += 1


@cocotb.test()
async def test_wdma_spill_park(dut):
    env = WdmaEnv(dut, seed=0x5EED_0112, aw_ready_p=0.9, w_ready_p=0.9, lat=(150, 220))
    await env.start()
    probe = _ParkProbe(dut, env)
    env.plan_jobs(40 if small_config() else 80, length_fn, spill_p=0.8, spill_max=10)
    await env.run(max_cycles=600_000)
    n_sp = sum(len(j.spills) for j in env.jobs)
    dut._log.info("spill bursts %d, most of one core in flight %d, cycles with a parked spill "
                  "burst %d, data AWs issued meanwhile %d", n_sp, probe.max_out,
                  probe.parked_cycles, probe.passed)
    assert env.axi.spill_bursts == n_sp
    assert probe.max_out > 2, "never more than two spill bursts of a core in flight"
    assert probe.max_out <= SPILL_PER_CORE
    assert probe.parked_cycles > 0, "no spill burst ever waited in the park"
    assert probe.passed > 0, "no data AW passed a parked spill burst"


CORE_ID_W = 2


class _TwoParkProbe:
    """Cycles with the parks of two cores occupied, data AWs issued in them, and every cycle in
    which the closed-burst head is a spill burst that neither issues nor parks: it may wait only
    for the W FIFO to reach its first beat, for a filling park, or for its own core's parked
    burst; any other wait is one that the per-core parks should have removed."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.two_parked = 0
        self.passed_two = 0
        self.data_head_two = 0
        self.own_waits = 0
        self.bad_waits = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        w = self.dut.u_wdma
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            await ReadOnly()
            parks = int(w.park_valid_q.value)
            if bin(parks).count("1") >= 2:
                self.two_parked += 1
                if int(w.bq_valid.value) and not (int(w.bq.value) >> CORE_ID_W) & 1:
                    self.data_head_two += 1
                if int(d.m_axi_awvalid_o.value) and int(d.m_axi_awready_i.value) and \
                        (int(d.m_axi_awid_o.value) >> 4) == 0:
                    self.passed_two += 1
            if not int(w.bq_valid.value):
                continue
            bq = int(w.bq.value)
            if not (bq >> CORE_ID_W) & 1:
                continue
            core = bq & ((1 << CORE_ID_W) - 1)
            room = (int(w.spill_room.value) >> core) & 1
            own_park = (parks >> core) & 1
            if int(w.bq_ready.value) or int(w.aw_valid_o.value) or (room and not own_park):
                continue    # issues or parks now, or waits only for the AW channel or a park
            if own_park:
                self.own_waits += 1     # its own core's parked burst goes first
            elif int(w.wlen_valid.value) or int(w.park_filling_q.value):
                pass        # waits for the W FIFO head or a filling park, then parks
            else:
                self.bad_waits.append((self.env.cycle, core, parks))


@cocotb.test()
async def test_wdma_spill_two_cores(dut):
    env = WdmaEnv(dut, seed=0x5EED_0113, aw_ready_p=0.9, w_ready_p=0.9, lat=(300, 400))
    await env.start()
    probe = _TwoParkProbe(dut, env)
    env.spill_runs = True
    env.spill_credit = True

    def bulk_len(rng):
        return rng.choice([rng.randint(1, 64), rng.randint(256, 2048)])

    env.plan_jobs(40 if small_config() else 80, bulk_len, spill_p=1.0, spill_max=10,
                  spill_cores=(0, 1))
    # Every eighth job sends ten spill bursts and no data, of cores 0 and 1 in turn, more
    # than a core's room, so both cores park one while the other jobs' data bursts follow; the
    # others send data only.
    plan = list(env.job_plan)
    for k, (words, st, det, irq, cross_p, first, spills) in enumerate(plan):
        if k % 8 != 3:
            plan[k] = (words, st, det, irq, cross_p, first, [])
        else:
            base = list(spills)
            while len(base) < 10:
                base.append((0, env.next_scratch, [env.rng.getrandbits(64) for _ in range(8)]))
                env.next_scratch += 64
            spills = [(i % 2, a, w) for i, (_, a, w) in enumerate(base[:10])]
            plan[k] = ([], st, det, irq, cross_p, first, spills)
    env.job_plan.clear()
    env.job_plan.extend(plan)
    await env.run(max_cycles=250_000)
    n_sp = sum(len(j.spills) for j in env.jobs)
    dut._log.info("spill bursts %d (BRESPs per core %s), cycles with two parks occupied %d, "
                  "data bursts at the closed-burst head meanwhile %d, data AWs issued "
                  "meanwhile %d, head waits behind the own park %d, spill bursts held for "
                  "their credit %d", n_sp, env.axi.spill_b, probe.two_parked,
                  probe.data_head_two, probe.passed_two, probe.own_waits, env.credit_holds)
    assert env.axi.spill_bursts == n_sp
    assert env.axi.spill_b[0] > 0 and env.axi.spill_b[1] > 0
    assert env.axi.spill_b[2] == 0 and env.axi.spill_b[3] == 0
    assert not probe.bad_waits, \
        f"a spill burst waited at the head with its own park free: {probe.bad_waits[:5]}"
    assert probe.own_waits == 0, \
        f"a spill burst waited {probe.own_waits} cycles at the head behind its own parked burst"
    # With 2 outstanding writes (the small configuration) a core does not reach its 5 owed
    # spill bursts in this layout, so the credit is not seen holding one there.
    if small_config():
        dut._log.info("INFO spill credit holds %d (small configuration)", env.credit_holds)
    else:
        assert env.credit_holds > 0, "the spill credit never held a spill burst back"
    assert probe.two_parked > 0, "the parks of two cores were never occupied at once"
    assert probe.data_head_two > 0, "no data burst reached the head past two parked bursts"
    assert probe.passed_two > 0, "no data AW passed two parked spill bursts"
