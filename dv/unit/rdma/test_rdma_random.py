"""Random read commands on all streams: realignment, nbytes, last and per-stream order.

Byte-unaligned addresses and lengths, 1-byte commands, commands across 4 KiB boundaries; the
AXI model answers out of order across IDs with random latency and RVALID gaps; every stream's
output has random backpressure.
"""

import cocotb

from tb_rdma import BB, NUM_STREAMS, RdmaEnv, small_config


def length_sampler(rng):
    r = rng.random()
    if r < 0.1:
        return 1
    if r < 0.35:
        return rng.randint(1, 3 * BB)
    if r < 0.75:
        return rng.randint(3 * BB, 700)
    return rng.randint(700, 4400)


@cocotb.test()
async def test_rdma_random(dut):
    env = RdmaEnv(dut, seed=0x5EED_0001, ar_ready_p=0.7, lat=(3, 80), gap_p=0.2)
    await env.start()
    env.out_ready_p = [env.rng.choice([0.3, 0.6, 0.9, 1.0]) for _ in range(NUM_STREAMS)]
    n = 120 if small_config() else 260
    cmds = env.random_layout(n, list(range(NUM_STREAMS)), length_sampler)
    # a few commands placed across a 4 KiB boundary on purpose
    for k in range(6):
        base = env.mem.base + (k + 50) * 4096
        cmds.append((k % NUM_STREAMS, base - env.rng.randint(1, 300), env.rng.randint(2, 600)))
    await env.run(cmds, max_cycles=400_000)
    crossing = sum(1 for _, a, n in cmds if a // 4096 != (a + n - 1) // 4096)
    dut._log.info("commands %d (4 KiB-crossing %d), beats checked %d, bursts %d, max "
                  "outstanding %d, cycles %d", len(cmds), crossing, env.sb.beats,
                  env.axi.issued_bursts, env.axi.max_outstanding, env.cycle)
    assert crossing >= 6
    assert env.sb.poisoned == 0
