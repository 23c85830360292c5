"""Random packets of 0 to 8 KiB on random TIDs, random TKEEP null bytes, back-pressure on the
input, the output and the read streams; every digest, every output byte and every error-log
record checked against the specification."""

import cocotb
from cocotb.triggers import ClockCycles

import profiles
from tb_inline import CFG, InlineEnv


@cocotb.test()
async def test_inline_random(dut):
    env = InlineEnv(dut, seed=11)
    await env.start()
    profiles.load(env)
    await ClockCycles(dut.clk_i, 3000)  # buffer init sweep
    n = 80 if CFG == "dc" else 40
    for _ in range(n):
        r = env.rng.random()
        if r < 0.1:
            nbytes = env.rng.randint(0, 3)
        elif r < 0.55:
            nbytes = env.rng.randint(0, 300)
        elif r < 0.9:
            nbytes = env.rng.randint(300, 4096)
        else:
            nbytes = env.rng.randint(4096, 8192)
        env.send(env.rng.randrange(16), nbytes)
    await env.drain()
    await env.idle()
    env.check()
    got = [r[0] for r in env.err_records]
    assert got == env.expected_records(), f"error records {got} expected {env.expected_records()}"
    assert env.jobs > n // 4, f"only {env.jobs} jobs"
    dut._log.info("packets %d, jobs %d (open %d), error records %d", n, env.jobs, env.open_jobs,
                  len(got))
