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
park (a spill burst waiting for room no longer holds the later AWs)."""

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
            if not int(d.u_wdma.park_valid_q.value):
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
