"""Read-data rate: four streams read 4 KiB each from a memory with 100-cycle latency, no
backpressure. Reports the fraction of aclk cycles with RVALID && RREADY between the first AR and
the last R beat (target at the top level: at least 75%).
"""

import cocotb

from tb_rdma import NUM_STREAMS, RdmaEnv, small_config


async def measure(dut, seed, unaligned):
    """One measurement from reset (a test runs one)."""
    env = RdmaEnv(dut, seed=seed, ar_ready_p=1.0, lat=100, gap_p=0.0, interleave=False)
    await env.start()
    streams = list(range(0, NUM_STREAMS, 2)) if NUM_STREAMS >= 8 else list(range(NUM_STREAMS))
    streams = streams[:4]
    cmds = []
    for k, s in enumerate(streams):
        addr = env.mem.base + k * 16384 + (env.rng.randrange(1, 16) if unaligned else 0)
        cmds.append((s, addr, 4096))
    await env.run(cmds, max_cycles=50_000)
    window = env.axi.last_r - env.axi.first_ar + 1
    frac = env.axi.r_beats / window
    dut._log.info("%s: %d streams x 4 KiB, %d R beats in %d cycles: read-valid fraction %.3f",
                  "unaligned" if unaligned else "aligned", len(streams), env.axi.r_beats,
                  window, frac)
    return frac


@cocotb.test()
async def test_rdma_throughput(dut):
    frac = await measure(dut, 0x5EED_0005, unaligned=False)
    if not small_config():
        assert frac >= 0.75, f"read-valid fraction {frac:.3f} below 0.75"
