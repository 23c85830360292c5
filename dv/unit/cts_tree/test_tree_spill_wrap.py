"""Spill sequence window: an 800-leaf SHA-256 tree at the on-chip limit 2 spills 399 times,
and one entry waits in the scratch buffer while 143 later spill bursts of the core are issued
and answered. Its spill read must still leave the read DMA's hold: the read DMA releases a spill
read only while (done - spill_seq) mod 256 < 128, so the read of so old an entry carries the
core's current spill count instead of the entry's own number (its own burst is long complete).
Checks the root, the spill and spill-read counts and every spill read's sequence number."""

import cocotb

from tree_env import TreeEnv, TreeJob, random_spec
from tree_model import ALG_SHA256


@cocotb.test()
async def test_tree_spill_wrap(dut):
    env = TreeEnv(dut, seed=313, watchdog_cycles=1_500_000)
    await env.start()
    rng = env.rng
    env.seq.cmd_ready_p = 1.0
    env.seq.gap_p = 0.0
    env.seq.lat = (10, 20)
    env.seq.spill_lat = (10, 20)
    env.out.bresp_lat = (5, 40)
    env.core.pass_ready_p = 1.0
    env.core.pad_ready_p = 1.0
    env.core.fb_gap_p = 0.0
    n = 800
    spec = random_spec(rng, ALG_SHA256, n, node_len=16, tmpl_len=40)
    job = TreeJob(spec, job_id=3, src_addr=0x20_0000, scratch_addr=0xC0000, stack_limit=2)
    s0 = env.out.spills
    r0 = env.seq.spill_reads
    await env.run_job(job, max_cycles=1_000_000)
    spills = env.out.spills - s0
    reads = env.seq.spill_reads - r0
    env.loop.log.info("spill bursts %d, spill reads %d", spills, reads)
    if spills != 399 or reads != spills:
        env.loop.error(f"{spills} spill bursts and {reads} spill reads, expected 399 of each")
    env.loop.check()
