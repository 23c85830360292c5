"""Throughput, every stall off, read latency 20 to 40, core model of 68 eclk per SHA-256
block plus 8 for the digest and squeeze after a pass's last message word:
  * one 4,096-leaf SHA-256 tree, node_len 16 and a 54-byte template with the height and the
    index (one block per node after a one-block prefix midstate, as SLH-DSA's SHA-256 trees);
  * one 1,024-leaf SHA-256 tree, node_len 32 and a 65-byte template (two blocks per node);
each on one lane and paired (both lanes; the core model runs the two lanes' passes at once).
Prints eclk per node and the cycles per node the tree sequencer adds to the core model's
time, and writes them to $BUILD_DIR/tree_perf.txt. The roots are checked like every other."""

import os

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256


@cocotb.test()
async def test_tree_perf(dut):
    env = TreeEnv(dut, seed=606, watchdog_cycles=2_000_000)
    await env.start()
    rng = env.rng
    env.seq.cmd_ready_p = 1.0
    env.seq.gap_p = 0.0
    env.seq.lat = (20, 40)
    env.core.pass_ready_p = 1.0
    env.core.pad_ready_p = 1.0
    env.core.fb_gap_p = 0.0
    env.core.real_latency = True
    env.out.ready_p = 1.0
    lines = []
    for n, nl, tl, pair in ((4096, 16, 54, False), (4096, 16, 54, True), (1024, 32, 65, False),
                            (1024, 32, 65, True)):
        spec = random_spec(rng, ALG_SHA256, n, node_len=nl, tmpl_len=tl, offsets="fixed",
                           prefix_blocks=1)
        job = TreeJob(spec, job_id=9, src_addr=0x10_0000, pair=pair)
        busy0 = env.core.core_busy_cycles
        cycles = await env.run_job(job, kill_at_end=False, max_cycles=1_500_000)
        passes = spec.passes()
        # The core model runs the two lanes' passes at once: per node it takes half its time.
        core = (env.core.core_busy_cycles - busy0) / (2 if pair else 1)
        lanes = "both lanes" if pair else "one lane"
        lines.append(f"SHA-256 tree of {n} leaves, node_len {nl}, template {tl} bytes, "
                     f"{lanes} (lane 1: {env.core.lane_passes[1]} passes): "
                     f"{cycles} eclk for {passes} nodes = {cycles / passes:.1f} eclk per node "
                     f"(core model {core / passes:.1f}, tree sequencer and pass hand-over "
                     f"{(cycles - core) / passes:.1f})")
        env.loop.log.info(lines[-1])
    out = os.environ.get("BUILD_DIR", ".")
    with open(os.path.join(out, "tree_perf.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    env.loop.check()
