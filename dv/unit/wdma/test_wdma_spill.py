"""Spill bursts on the write path: 60 % of the jobs send one to four spill bursts (header word
with the 64-byte aligned scratch address and a random core, then eight spill words) between
their data bursts, beside jobs with data only, under AW/W backpressure and random B latency,
first with OKAY responses, then with SLVERR/DECERR on 15 % of the spill bursts and 5 % of the
data bursts. The environment checks every spill burst (one AW at its header's address with
AWID {IDC_SPILL, core}, 64 bytes, all strobes, its bytes), at most SPILL_PER_CORE spill bursts
of a core in flight, the job's record after every data and spill BRESP of the job, WRITE_BUS
for a job with any failed spill or data write, out_bytes and the destination without spill
bytes, and spill_done_cnt_o per core against the spill BRESPs given on the port."""

import cocotb

from tb_wdma import ST_WRITE_BUS, WdmaEnv, small_config


def length_fn(rng):
    return rng.choice([0, rng.randint(1, 64), rng.randint(1, 700)])


async def run_phase(dut, seed, spill_err_p, data_err_p):
    env = WdmaEnv(dut, seed=seed, aw_ready_p=0.7, w_ready_p=0.8, lat=(2, 60),
                  data_err_p=data_err_p, spill_err_p=spill_err_p)
    await env.start()
    env.plan_jobs(40 if small_config() else 100, length_fn, spill_p=0.6)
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
