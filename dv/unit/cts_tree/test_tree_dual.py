"""Two TREE jobs on one core (hce_cts_tree_dual, TB=dual): context 0 on lane 0 and context 1
on lane 1 at once, each against tree_model with its own models of the sequencer, core and
output, the spill sequence and the BRESP count shared as in the core.
- random leaf counts from 1 to 300 on both contexts, SHA-256, SHA-512 and SHAKE256, random
  node lengths and templates; in every pair one job spills at a limit of 2 or 3 and the
  other runs without a limit;
- a kill of one job in its middle while the other completes (both ways round), and the next
  pair right;
- a two-bit node-stack injection while only context 1 writes: context 1 ends with one
  ST_STACK_ECC whose word address is in bank 1 (256 or more), context 0's job beside it
  completes right; a one-bit injection into context 0's bank while both run is corrected;
- the lane release: a paired tree on context 0 gives lane 1 up in its middle (done bit 1,
  then no further lane-1 pass), context 1 takes lane 1, both roots right;
- INFO figure: two 256-leaf SHA-256 trees (node_len 16, one-block template) at once, one per
  lane, against the same trees one after the other on lane 0 alone and paired."""

import cocotb

from tree_dual_env import DualEnv
from tree_env import ST_STACK_ECC, TreeJob, random_spec
from tree_model import ALG_SHA256, ALG_SHA512, ALG_SHAKE256

ALGS = (ALG_SHA256, ALG_SHA256, ALG_SHA512, ALG_SHAKE256)


def job_of(env, rng, n, job_id, limit=0, alg=None, node_len=None, base=0):
    spec = random_spec(rng, alg if alg is not None else rng.choice(ALGS), n,
                       node_len=node_len)
    return TreeJob(spec, job_id=job_id, src_addr=base + 0x1000 + rng.randrange(64),
                   scratch_addr=base + 0x80000 + 64 * rng.randrange(16), stack_limit=limit,
                   pair=False)


async def run_pair(d, job_a, job_b, gap):
    """Both jobs at once: context 1's start gap cycles after context 0's."""
    ta = cocotb.start_soon(d.a.run_job(job_a, kill_at_end=True))
    await d.a.loop.cycles(gap)
    tb = cocotb.start_soon(d.b.run_job(job_b, kill_at_end=True))
    await ta
    await tb


@cocotb.test()
async def test_tree_dual_pairs(dut):
    d = DualEnv(dut, seed=901)
    await d.start()
    rng = d.a.rng
    for i in range(12):
        n_a = rng.choice((1, 2, 3, rng.randint(4, 40), rng.randint(41, 300)))
        n_b = rng.choice((1, 2, 5, rng.randint(4, 40), rng.randint(41, 300)))
        spill_a = i % 2 == 0
        job_a = job_of(d.a, rng, n_a, (2 * i) & 0xE, limit=rng.choice((2, 3)) if spill_a else 0)
        job_b = job_of(d.b, rng, n_b, (2 * i + 1) & 0xF,
                       limit=0 if spill_a else rng.choice((2, 3)), base=0x100000)
        await run_pair(d, job_a, job_b, rng.randint(1, 60))
        d.a.loop.log.info("pair %d: %d and %d leaves, spills %d and %d", i, n_a, n_b,
                          d.a.out.spills, d.b.out.spills)
    if d.a.out.spills + d.b.out.spills == 0:
        d.a.loop.error("no spill burst in the whole test")
    d.check()


async def kill_mid(env, job, at_pass):
    """Start job, kill it once its core model has taken at_pass passes."""
    await env.wait_idle()
    env.seq.start(job)
    env.core.start(job)
    env.out.start(job)
    env.ctl.start_req = job
    await env.loop.cycles(1)
    await env.loop.wait_for(lambda: env.core.passes >= at_pass, 200000, "kill point")
    await env.kill_job()


@cocotb.test()
async def test_tree_dual_kill(dut):
    d = DualEnv(dut, seed=902)
    await d.start()
    rng = d.a.rng
    for i in range(4):
        killed_b = i % 2 == 0
        job_a = job_of(d.a, rng, rng.randint(40, 120), 2 * i, limit=rng.choice((0, 2)),
                       alg=ALG_SHA256)
        job_b = job_of(d.b, rng, rng.randint(40, 120), 2 * i + 1, limit=rng.choice((0, 2)),
                       alg=ALG_SHA256, base=0x100000)
        if killed_b:
            ta = cocotb.start_soon(d.a.run_job(job_a, kill_at_end=True))
            await d.a.loop.cycles(rng.randint(1, 30))
            await kill_mid(d.b, job_b, rng.randint(3, 30))
            await ta
        else:
            tb = cocotb.start_soon(d.b.run_job(job_b, kill_at_end=True))
            await d.a.loop.cycles(rng.randint(1, 30))
            await kill_mid(d.a, job_a, rng.randint(3, 30))
            await tb
        # The next pair on both contexts is right.
        await run_pair(d, job_of(d.a, rng, rng.randint(2, 60), 2 * i, alg=ALG_SHA256),
                       job_of(d.b, rng, rng.randint(2, 60), 2 * i + 1, alg=ALG_SHA256,
                              base=0x100000), rng.randint(1, 20))
    d.check()


@cocotb.test()
async def test_tree_dual_ecc(dut):
    d = DualEnv(dut, seed=903)
    await d.start()
    rng = d.a.rng
    a, b = d.a, d.b
    ras = a.ras  # the core's RAS ports: both banks' merged events
    # Two-bit flip into context 1's bank: armed while only context 1 writes.
    job_b = job_of(b, rng, 24, 1, alg=ALG_SHA256, base=0x100000)
    await b.wait_idle()
    b.seq.start(job_b)
    b.core.start(job_b)
    b.out.start(job_b)
    e0 = len(b.ctl.errs)
    u0 = len(ras.uncorr)
    f0 = len(ras.fired)
    a0 = len(a.ctl.errs)
    pos = rng.randrange(71)
    ras.arm(1, pos, pos + 1)
    b.ctl.start_req = job_b
    await b.loop.cycles(1)
    await b.loop.wait_for(lambda: len(ras.fired) > f0, 20000, "injection into bank 1")
    # Context 0's job runs beside the failing one.
    job_a = job_of(a, rng, 37, 0, alg=ALG_SHA256)
    ta = cocotb.start_soon(a.run_job(job_a, kill_at_end=True))
    await b.loop.wait_for(lambda: len(b.ctl.errs) > e0, 40000, "context 1's error report")
    _, status, detail = b.ctl.errs[e0]
    if status != ST_STACK_ECC:
        b.loop.error(f"context 1: status {status:#x}")
    if detail < 256:
        b.loop.error(f"context 1: detail {detail:#x} is not in bank 1")
    addrs = [x for _, x in ras.uncorr[u0:]]
    if detail not in addrs:
        b.loop.error(f"context 1: detail {detail:#x}, uncorrectable events at {addrs}")
    b.loop.log.info("context 1: STACK_ECC at word %#x", detail)
    await b.kill_job()
    await ta
    if len(a.ctl.errs) != a0:
        a.loop.error("context 0 reported an error for context 1's flip")
    if len(b.ctl.errs) != e0 + 1:
        b.loop.error(f"context 1: {len(b.ctl.errs) - e0} error reports")
    if len(ras.fired) != f0 + 1:
        a.loop.error(f"the injection fired {len(ras.fired) - f0} times")
    # One-bit flip while both run: corrected, both roots right.
    c0 = len(ras.corr)
    ras.arm(0, rng.randrange(72))
    await run_pair(d, job_of(a, rng, 30, 2, alg=ALG_SHA256),
                   job_of(b, rng, 30, 3, alg=ALG_SHA256, base=0x100000), 3)
    if len(ras.corr) == c0:
        a.loop.error("one-bit injection: no corrected event")
    # Clean pair afterwards.
    await run_pair(d, job_of(a, rng, 19, 4), job_of(b, rng, 21, 5, base=0x100000), 7)
    d.check()


@cocotb.test()
async def test_tree_dual_release(dut):
    d = DualEnv(dut, seed=904)
    await d.start()
    rng = d.a.rng
    a, b = d.a, d.b
    for i in range(3):
        dut.lane1_b_i.value = 0
        job_a = job_of(a, rng, rng.randint(60, 200), 2 * i, alg=ALG_SHA256,
                       limit=rng.choice((0, 3)))
        job_a.pair = True
        ta = cocotb.start_soon(a.run_job(job_a, kill_at_end=True))
        await a.loop.wait_for(lambda: a.core.job is job_a and a.core.passes >= 10, 100000,
                              "paired passes")
        dut.ctrl_cts_release_i.value = 1
        await a.loop.wait_for(lambda: int(dut.cts_ctrl_done_o.value) & 2, 20000,
                              "lane 1 released (done bit 1)")
        dut.ctrl_cts_release_i.value = 0
        await a.loop.cycles(2)
        dut.lane1_b_i.value = 1
        job_b = job_of(b, rng, rng.randint(2, 80), 2 * i + 1, alg=ALG_SHA256, base=0x100000)
        a.loop.log.info("release %d: lane 1 released at cycle %d after %d passes (lane 1: %d); "
                        "templates %d and %d bytes", i, a.loop.cycle, a.core.passes,
                        a.core.lane_passes[1], len(job_a.spec.template),
                        len(job_b.spec.template))
        await b.run_job(job_b, kill_at_end=True)
        await ta
    d.check()


@cocotb.test()
async def test_tree_dual_perf(dut):
    d = DualEnv(dut, seed=905)
    await d.start()
    rng = d.a.rng
    a, b = d.a, d.b
    # Every stall off, read latency 20 to 40, the core model's real latency (test_tree_perf).
    for env in (a, b):
        env.seq.cmd_ready_p = 1.0
        env.seq.gap_p = 0.0
        env.seq.lat = (20, 40)
        env.core.pass_ready_p = 1.0
        env.core.pad_ready_p = 1.0
        env.core.fb_gap_p = 0.0
        env.core.real_latency = True
        env.out.ready_p = 1.0
    nodes = 255

    def perf_job(env, job_id, base, pair):
        spec = random_spec(rng, ALG_SHA256, 256, node_len=16, tmpl_len=54, prefix_blocks=1,
                           offsets="fixed")
        return TreeJob(spec, job_id=job_id, src_addr=base + 0x1000,
                       scratch_addr=base + 0x80000, pair=pair)

    # One after the other on lane 0 alone, then paired (both lanes), then at once.
    dut.lane1_b_i.value = 1
    t_a = await a.run_job(perf_job(a, 0, 0, False), kill_at_end=False)
    t_b = await b.run_job(perf_job(b, 1, 0x100000, False), kill_at_end=False)
    dut.lane1_b_i.value = 0
    t_p1 = await a.run_job(perf_job(a, 2, 0, True), kill_at_end=False)
    t_p2 = await a.run_job(perf_job(a, 4, 0, True), kill_at_end=False)
    dut.lane1_b_i.value = 1
    # One job bus: context 1's start one cycle after context 0's (counted in its time).
    ta = cocotb.start_soon(a.run_job(perf_job(a, 6, 0, False), kill_at_end=False))
    await a.loop.cycles(1)
    tb = cocotb.start_soon(b.run_job(perf_job(b, 7, 0x100000, False), kill_at_end=False))
    t_both = max(await ta, 1 + await tb)
    a.loop.log.info("INFO two 256-leaf SHA-256 trees (node_len 16, one-block template): one "
                    "after the other on one lane %.1f eclk per node, one after the other "
                    "paired %.1f, at once on one core (one per lane) %.1f (model core, unit "
                    "bench)", (t_a + t_b) / (2 * nodes), (t_p1 + t_p2) / (2 * nodes),
                    t_both / (2 * nodes))
    d.check()
