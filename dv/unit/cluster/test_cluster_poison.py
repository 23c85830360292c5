"""Read poison: a poisoned beat ends the job DATA_BUS (bus_err = 1) or DATA_ECC (bus_err = 0)
with no DATA word; on one lane of a SHA-256 pair while the other completes, on SHA-512, on
the last beat of a SHAKE256 job, on the first beat (aux) of a cSHAKE job; clean jobs after."""

import cocotb

from cluster_env import ClusterEnv
from hce_codes import ST_DATA_BUS, ST_DATA_ECC


def poisoned(job, beat, bus_err):
    job.poison = (beat, bus_err)
    job.exp_status = ST_DATA_BUS if bus_err else ST_DATA_ECC
    job.label += f" poison@{beat}{' bus' if bus_err else ' ecc'}"
    return job


@cocotb.test()
async def test_cluster_poison(dut):
    env = ClusterEnv(dut, seed=1605, job_gap_prob=0.0, early_prob=0.0, watchdog_cycles=100_000)
    await env.start()
    mk = env.make_job
    bb = env.beat_bytes
    await env.run([poisoned(mk("sha256", 2000), 20, 1), mk("sha224", 1500)], what="pair A")
    await env.run([mk("sha256", 1800), poisoned(mk("sha256", 900), 0, 0)], what="pair B")
    await env.run([poisoned(mk("sha512", 3000), 100, 0)], what="sha512")
    n = 2500
    await env.run([poisoned(mk("shake256", n, 100), (n + bb - 1) // bb - 1, 1)],
                  what="shake256 last beat")
    await env.run([poisoned(mk("cshake256", 300, 64, b"name", b"S" * 20), 0, 0)],
                  what="cshake aux")
    await env.run([poisoned(mk("sha3_512", 70), 1, 1), mk("sha256", 10), mk("sha256", 0)],
                  what="sha3 + clean")
    jobs = [mk("sha256", 200), mk("sha224", 64), mk("sha384", 300), mk("shake128", 10, 500)]
    await env.run(jobs, what="clean jobs")
    env.summary("poison")
    env.finish()
