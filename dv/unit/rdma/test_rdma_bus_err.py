"""SLVERR/DECERR on chosen read beats: poison on the failing beat's output and every later beat
of the command, bus_err set; other commands and streams unaffected.
"""

import cocotb

from tb_rdma import BB, NUM_STREAMS, RdmaEnv, small_config


def length_sampler(rng):
    r = rng.random()
    if r < 0.1:
        return 1
    if r < 0.4:
        return rng.randint(1, 4 * BB)
    return rng.randint(4 * BB, 2500)


@cocotb.test()
async def test_rdma_bus_err(dut):
    env = RdmaEnv(dut, seed=0x5EED_0002, ar_ready_p=0.8, lat=(3, 50), gap_p=0.15, err_p=0.12)
    await env.start()
    env.out_ready_p = [env.rng.choice([0.5, 0.8, 1.0]) for _ in range(NUM_STREAMS)]
    n = 80 if small_config() else 160
    cmds = env.random_layout(n, list(range(NUM_STREAMS)), length_sampler)
    await env.run(cmds, max_cycles=300_000)
    dut._log.info("commands %d, beats checked %d, poisoned %d, failing beats %d, cycles %d",
                  len(cmds), env.sb.beats, env.sb.poisoned, len(env.axi.bus_err_beats),
                  env.cycle)
    assert env.sb.poisoned > 0, "no poisoned beat was produced"
    assert env.sb.beats > env.sb.poisoned, "every beat poisoned"
