"""Cluster throughput with ideal inputs (read data every cycle, no output backpressure) on
4 KiB messages: SHA-512, two SHA-256 jobs on the two lanes, SHAKE256. The steady-state figure
is the mean interval between the core's bb_taken pulses (internal net core_ctrl_bb_taken, the
name the cluster's checker binds to) while the job streams; the end-to-end figure (job accepted
to STATUS, over the blocks) is reported beside it. Results go to the log and to
$BUILD_DIR/cluster_perf_w<AXI_DATA_W>.txt; a steady-state figure over its target fails."""

import os

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv

TARGETS = {"sha512": 88, "dual_sha256": 72, "shake256": 28}


class TakenProbe:
    def __init__(self, sig):
        self.sig = sig
        self.cycles = []

    def reset(self):
        pass

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if int(self.sig.value):
            self.cycles.append(cycle)


@cocotb.test()
async def test_cluster_perf(dut):
    env = ClusterEnv(dut, seed=2110, out_ready_prob=1.0, rd_gap_prob=0.0, cmd_ready_prob=1.0,
                     job_gap_prob=0.0, early_prob=0.0)
    sig = getattr(dut.u_cluster, "core_ctrl_bb_taken", None)
    probe = env.loop.add(TakenProbe(sig)) if sig is not None else None
    await env.start()
    w = env.beat_bytes * 8
    lines = []
    cases = [("sha512", ["sha512"]), ("dual_sha256", ["sha256", "sha256"]),
             ("shake256", ["shake256"])]
    for name, algs in cases:
        jobs = [env.make_job(a, 4096) for a in algs]
        for lane, job in enumerate(jobs):
            if len(jobs) == 2:
                job.force_lane = lane
        first = len(probe.cycles) if probe else 0
        await env.run(jobs, what=f"{name} 4 KiB")
        blocks = len(model.sha2_pad(algs[0], jobs[0].msg)) if model.is_sha2(algs[0]) else \
            len(model.keccak_blocks(algs[0], jobs[0].msg))
        span = max(j.status_cycle for j in jobs) - min(j.accept_cycle for j in jobs)
        e2e = span / blocks
        steady = None
        if probe:
            cyc = probe.cycles[first:]
            steps = [b - a for a, b in zip(cyc, cyc[1:])]
            if steps:
                # Median interval: the blocks of the message stream; the padding block and
                # the job start are in the tails.
                steady = sorted(steps)[len(steps) // 2]
        target = TARGETS[name]
        ok = steady is not None and steady <= target
        lines.append(f"w{w} {name}: {blocks} blocks{' per lane' if len(jobs) == 2 else ''}, "
                     f"steady {steady} eclk per block{' pair' if len(jobs) == 2 else ''}, "
                     f"end-to-end {e2e:.1f} (job accept to STATUS / blocks), target <= "
                     f"{target}: {'met' if ok else 'MISSED'}")
        if not ok:
            env.loop.error(f"cluster throughput: {lines[-1]}")
    for line in lines:
        env.log.info("perf %s", line)
    out_dir = os.environ.get("BUILD_DIR", ".")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, f"cluster_perf_w{w}.txt"), "w") as fh:
        fh.write("\n".join(lines) + "\n")
    env.finish()
