"""ST_RETRY rewinds a job's output: half of the jobs first send a prefix of other bytes and an
ST_RETRY status word, then all their words from the start and their final status. Data lands
in memory at its BRESP, which comes after a random latency and out of order across IDs, so a
first-attempt write that landed after a retry write at the same address would leave wrong bytes:
every destination must hold exactly the retry's bytes when the record is written, out_bytes is
the retry's byte count, each job has one record, and the retry's first DATA word is taken only
once every write of the first attempt has its BRESP. SLVERR/DECERR on 5 % of data bursts: an
error of the first attempt is kept (the job completes WRITE_BUS). rew_done_tgl_o toggles the
job's bit exactly once per ST_RETRY, only with every write of the first attempt answered.
"""

import cocotb

from tb_wdma import WdmaEnv, small_config


def length_fn(rng):
    return rng.randint(0, 600)


@cocotb.test()
async def test_wdma_retry(dut):
    env = WdmaEnv(dut, seed=0x5EED_0107, aw_ready_p=0.9, w_ready_p=0.9, lat=(2, 80),
                  data_err_p=0.05)
    await env.start()
    env.plan_jobs(50 if small_config() else 120, length_fn, retry_p=0.5)
    await env.run(max_cycles=400_000)
    wbus = sum(1 for j in env.jobs if j.write_err)
    dut._log.info("jobs %d, retried %d, with a failed data write %d, cycles %d", len(env.jobs),
                  env.retries, wbus, env.cycle)
    assert env.retries > 10
    assert env.rew_toggles == env.retries, \
        f"{env.rew_toggles} rewind-done toggles for {env.retries} ST_RETRY words"
