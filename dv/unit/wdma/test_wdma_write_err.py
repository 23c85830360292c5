"""SLVERR/DECERR on data write bursts: the job's record carries WRITE_BUS, cw_err and an error
record follow the record's BRESP; engine-reported errors (DATA_BUS, DATA_ECC, CTX_ECC,
STATE_PARITY, KEY_ECC, STACK_ECC, KEY_EMPTY, ABORTED) keep their status and are logged with the
RAM id of the status (RAM_NONE for errors that are not RAM errors; the bank lane of the detail
for STATE_PARITY).
"""

import cocotb

from tb_wdma import ST_ABORTED, ST_CTX_ECC, ST_DATA_BUS, ST_DATA_ECC, ST_KEY_ECC, ST_OK, \
    ST_STACK_ECC, ST_STATE_PARITY, ST_WRITE_BUS, WdmaEnv, small_config

ST_KEY_EMPTY = 0x0A


def length_fn(rng):
    return rng.randint(1, 800)


def status_fn(rng):
    if rng.random() < 0.8:
        return ST_OK, 0
    return rng.choice([ST_DATA_BUS, ST_DATA_ECC, ST_CTX_ECC, ST_STATE_PARITY, ST_KEY_ECC,
                       ST_STACK_ECC, ST_KEY_EMPTY, ST_ABORTED]), rng.getrandbits(16)


@cocotb.test()
async def test_wdma_write_err(dut):
    env = WdmaEnv(dut, seed=0x5EED_0102, aw_ready_p=0.8, w_ready_p=0.8, lat=(2, 40),
                  data_err_p=0.1)
    await env.start()
    env.plan_jobs(50 if small_config() else 120, length_fn, status_fn=status_fn)
    await env.run(max_cycles=300_000)
    wbus = sum(1 for j in env.jobs if j.write_err)
    dut._log.info("jobs %d, with a failed data write %d, error records %d, cw_err %d",
                  len(env.jobs), wbus, len(env.got["rec"]), len(env.got["err"]))
    assert wbus > 0
    assert sum(1 for r in env.got["rec"] if r[0] == ST_WRITE_BUS) == wbus
