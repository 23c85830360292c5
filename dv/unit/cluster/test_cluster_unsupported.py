"""Operations and flags this build does not run (HMAC, KMAC, CHAIN, TREE whose FEAT_* bit is
clear; HASH with the xof flag, with any session flags; an HMAC squeeze part): STATUS
UNSUPPORTED with detail 0, no DATA, no read command (not even for a KMAC customization string)
and no context request, accepted under the lane rules; the supported jobs around them are
unaffected. Cases the build runs are left out (their own tests cover them)."""

import cocotb

from cluster_env import ClusterEnv
from cluster_job import runs
from hce_codes import (FLAG_FIRST, FLAG_LAST, FLAG_SQUEEZE, FLAG_XOF, OP_CHAIN, OP_HASH,
                       OP_HMAC, OP_KMAC, OP_TREE, ST_UNSUPPORTED)


@cocotb.test()
async def test_cluster_unsupported(dut):
    env = ClusterEnv(dut, seed=1807, watchdog_cycles=50_000)
    await env.start()
    mk = env.make_job
    both = FLAG_FIRST | FLAG_LAST
    cases = [(OP_HMAC, "sha256", both), (OP_HMAC, "sha512", both), (OP_KMAC, "cshake128", both),
             (OP_KMAC, "cshake256", both), (OP_CHAIN, "sha256", both), (OP_TREE, "sha512", both),
             (OP_HASH, "sha256", both | FLAG_XOF), (OP_HASH, "sha3_256", FLAG_LAST | FLAG_XOF),
             (OP_HASH, "sha512", FLAG_XOF), (OP_HASH, "shake128", FLAG_SQUEEZE | FLAG_XOF),
             (OP_HMAC, "sha256", FLAG_FIRST), (OP_KMAC, "cshake128", FLAG_SQUEEZE)]
    jobs = []
    cases = [c for c in cases + [(OP_KMAC, "cshake256", both), (OP_HMAC, "sha256",
                                                                 FLAG_SQUEEZE)]
             if not runs(*c)]
    for op, alg, flags in cases:
        s = b"custom" if op == OP_KMAC and alg == "cshake256" else b""
        job = mk(alg, 100, op=op, flags=flags, s=s,
                 label=f"unsupported op {op} {alg} flags {flags}{' S' if s else ''}")
        job.exp_status = ST_UNSUPPORTED
        jobs.append(job)
        jobs.append(mk("sha256", env.rng.randrange(300)))
    await env.run(jobs, what="unsupported mix")
    if env.ctx.log:
        env.loop.error(f"{len(env.ctx.log)} context requests for one-shot and unsupported jobs")
    # Back-to-back unsupported jobs of 64-bit and Keccak algorithms (each needs both lanes
    # idle), then a SHA-256 job offered at once on either lane (before its lane rule holds):
    # the cluster must hold job_ready_o low until the second unsupported job's lane is idle.
    env.driver.gap_prob = 0.0
    for i in range(8):
        # A job this build never runs: cSHAKE under HMAC or TREE, the xof flag on HASH.
        u1 = mk(("sha512", "cshake128", "sha384", "shake256")[i % 4], 10, op=OP_HASH,
                flags=both | FLAG_XOF, label=f"unsupported back-to-back {i}a")
        u2 = mk(("cshake256", "cshake128", "cshake256", "cshake128")[i % 4], 10,
                op=(OP_TREE, OP_HMAC)[i % 2], label=f"unsupported back-to-back {i}b")
        for u in (u1, u2):
            u.exp_status = ST_UNSUPPORTED
            u.force_lane = 0
        early = mk("sha256", 40 + i)
        early.force_lane = i // 2 % 2
        early.present_early = True
        env.sb.ready_prob = (1.0, 0.5)[i % 2]
        await env.run([u1, u2, early], what=f"back-to-back unsupported jobs {i}")
    env.sb.ready_prob = 0.8
    env.summary("unsupported")
    env.finish()
