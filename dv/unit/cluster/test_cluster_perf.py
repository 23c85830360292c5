"""Cluster throughput on 4 KiB messages with ideal inputs (read data every cycle, no output
backpressure), against the requirement targets:
  SHA-512               <= 88 eclk per 1024-bit block
  dual-lane SHA-256     <= 72 eclk per two 512-bit blocks (two 4 KiB jobs, one per lane)
  SHAKE256              <= 28 eclk per 1088-bit rate block
The figure is the mean interval between consecutive block starts (bb_taken of the core, the
internal net the cluster checker binds to) over every block of the job, the padding block
included: (last start - first start) / (starts - 1). For the dual-lane figure every block must
carry both lanes (lane mask 2'b11 on the core command channel) but at most the first and
last, so the interval is per block pair. Beside it the end-to-end figure, job accepted to
STATUS over the blocks, is reported (not a target). Every digest is checked as in every test.
Results go to the log and to $BUILD_DIR/cluster_perf_w<AXI_DATA_W>.txt; a missed target
fails the test. Run alone with `make perf`."""

import os

import cocotb

from cluster_env import ClusterEnv

TARGETS = {"sha512": 88, "dual_sha256": 72, "shake256": 28}
UNIT = {"sha512": "per 1024-bit block", "dual_sha256": "per two 512-bit blocks",
        "shake256": "per 1088-bit block", "sha256": "per 512-bit block"}
# With two SHA-2 rounds per cycle (make SHA2_RPC=2): the option's targets, and single-lane
# SHA-256 per block as well.
RPC = int(os.environ.get("HCE_SHA2_RPC", "1") or "1")
if RPC == 2:
    TARGETS.update({"sha512": 48, "dual_sha256": 40, "sha256": 40})
RPC_TAG = "_r2" if RPC == 2 else ""


@cocotb.test()
async def test_cluster_perf(dut):
    env = ClusterEnv(dut, seed=2110, out_ready_prob=1.0, rd_gap_prob=0.0, cmd_ready_prob=1.0,
                     job_gap_prob=0.0, early_prob=0.0, probe=True, watchdog_cycles=100_000)
    await env.start()
    w = env.beat_bytes * 8
    lines = []
    cases = [("sha512", ["sha512"]), ("dual_sha256", ["sha256", "sha256"]),
             ("shake256", ["shake256"])]
    if RPC == 2:
        cases.append(("sha256", ["sha256"]))
    for name, algs in cases:
        jobs = [env.make_job(a, 4096) for a in algs]
        for lane, job in enumerate(jobs):
            job.force_lane = lane
        start = env.loop.cycle
        first_taken = len(env.probe.taken)
        await env.run(jobs, what=f"{name} 4 KiB")
        blocks = jobs[0].blocks()
        starts = env.probe.taken[first_taken:]
        masks = [m for _, m in env.probe.blocks_since(start)]
        target = TARGETS[name]
        figure = None
        problems = []
        # A pair whose second job starts a few cycles later may run its first and last
        # blocks alone (one more block start); every other block carries both lanes.
        allowed = (blocks, blocks + 1) if len(jobs) == 2 else (blocks,)
        if len(starts) not in allowed:
            problems.append(f"{len(starts)} block starts for {blocks} blocks"
                            f"{' per lane' if len(jobs) == 2 else ''}")
        elif len(starts) > 1:
            figure = (starts[-1] - starts[0]) / (len(starts) - 1)
        if len(jobs) == 2 and masks[1:-1].count(0b11) != len(masks) - 2:
            problems.append(f"not in lockstep: lane masks {masks}")
        span = max(j.status_cycle for j in jobs) - min(j.accept_cycle for j in jobs)
        ok = figure is not None and figure <= target and not problems
        lines.append(f"w{w} {name}: {blocks} blocks{' per lane' if len(jobs) == 2 else ''}, "
                     f"{'-' if figure is None else f'{figure:.2f}'} eclk {UNIT[name]} "
                     f"(mean block-start interval), end-to-end {span / blocks:.1f} (job accept "
                     f"to STATUS / blocks), target <= {target}: {'met' if ok else 'MISSED'}"
                     + (f" ({'; '.join(problems)})" if problems else ""))
        if not ok:
            env.loop.error(f"cluster throughput: {lines[-1]}")
    for line in lines:
        env.log.info("perf %s", line)
    out_dir = os.environ.get("BUILD_DIR", ".")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, f"cluster_perf_w{w}{RPC_TAG}.txt"), "w") as fh:
        fh.write("\n".join(lines) + "\n")
    env.finish()
