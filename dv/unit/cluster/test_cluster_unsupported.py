"""Operations and session flags this build does not run yet (HMAC, KMAC, CHAIN, TREE; HASH
with first only, last only, neither, or squeeze): STATUS UNSUPPORTED with no DATA, and the
supported jobs around them are unaffected."""

import cocotb

from cluster_env import ClusterEnv
from hce_codes import (FLAG_FIRST, FLAG_LAST, FLAG_SQUEEZE, OP_CHAIN, OP_HASH, OP_HMAC,
                       OP_KMAC, OP_TREE, ST_UNSUPPORTED)


@cocotb.test()
async def test_cluster_unsupported(dut):
    env = ClusterEnv(dut, seed=1807)
    await env.start()
    mk = env.make_job
    both = FLAG_FIRST | FLAG_LAST
    cases = [(OP_HMAC, "sha256", both), (OP_HMAC, "sha512", both), (OP_KMAC, "cshake128", both),
             (OP_KMAC, "cshake256", both), (OP_CHAIN, "sha256", both), (OP_TREE, "sha512", both),
             (OP_HASH, "sha256", FLAG_FIRST), (OP_HASH, "sha3_256", FLAG_LAST),
             (OP_HASH, "sha512", 0), (OP_HASH, "shake128", FLAG_LAST | FLAG_SQUEEZE)]
    jobs = []
    for op, alg, flags in cases:
        job = mk(alg, 100, op=op, flags=flags, label=f"unsupported op {op} {alg} flags {flags}")
        job.exp_status = ST_UNSUPPORTED
        jobs.append(job)
        jobs.append(mk("sha256", env.rng.randrange(300)))
    await env.run(jobs, what="unsupported mix")
    env.summary("unsupported")
    env.finish()
