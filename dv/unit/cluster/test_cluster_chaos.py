"""Random races on a fixed seed: short jobs of every mode on both lanes under heavy read gaps,
command stalls and output backpressure, with abort_i pulses on random lanes at random times
(at acceptance, mid-absorb, during the digest or the output, on an idle lane) and poison on
random beats. Every job must end with one STATUS: an aborted job ABORTED (or OK with all its
bytes if the abort raced its end), its DATA a correct prefix; a poisoned job its read error
with no DATA; every other job OK with every byte right; read data always drained."""

import os

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv
from hce_codes import ST_DATA_BUS, ST_DATA_ECC

ALGS = model.SHA2_ALGS + model.SHA3_ALGS + model.XOF_ALGS + ("sha224", "sha256") * 3


class RandomAborts:
    def __init__(self, env, prob):
        self.env = env
        self.prob = prob
        self.count = 0

    def reset(self):
        pass

    def drive(self, cycle):
        if self.env.rng.random() < self.prob:
            self.env.abort(self.env.rng.choice((0, 1)))
            self.count += 1

    def sample(self, cycle):
        pass


@cocotb.test()
async def test_cluster_chaos(dut):
    env = ClusterEnv(dut, seed=2211, out_ready_prob=0.3, rd_gap_prob=0.5, cmd_ready_prob=0.4,
                     job_gap_prob=0.3, early_prob=0.3, watchdog_cycles=300_000)
    # HCE_CHAOS_ABORT_PROB: abort pulses per cycle (0 runs the races without aborts).
    aborts = RandomAborts(env, float(os.environ.get("HCE_CHAOS_ABORT_PROB", 1 / 700)))
    await env.start()
    env.loop.components.insert(0, aborts)
    rng = env.rng
    jobs = []
    bb = env.beat_bytes
    for _ in range(220):
        alg = rng.choice(ALGS)
        length = rng.choice((0, 1, rng.randrange(400), model.block_bytes(alg) - 1,
                             model.block_bytes(alg)))
        out_len = None
        n = s = b""
        if model.is_xof(alg):
            out_len = rng.randrange(1, 400)
        if alg.startswith("cshake"):
            n = rng.randbytes(rng.randrange(8))
            s = rng.randbytes(rng.randrange(16))
        job = env.make_job(alg, length, out_len, n, s)
        beats = (len(n) + len(s) + bb - 1) // bb + (length + bb - 1) // bb
        if beats and rng.random() < 0.1:
            bus = rng.choice((0, 1))
            job.poison = (rng.randrange(beats), bus)
            job.exp_status = ST_DATA_BUS if bus else ST_DATA_ECC
            job.label += " poison"
        jobs.append(job)
    await env.run(jobs, max_cycles=2_000_000, what="chaos")
    aborted = [j for j in jobs if j.abort_ok]
    stats = {}
    for j in jobs:
        stats[j.status] = stats.get(j.status, 0) + 1
    env.log.info("chaos: %d abort pulses, %d jobs hit, statuses %s, max DATA words after "
                 "abort %d", aborts.count, len(aborted), stats,
                 max([j.words_after_abort for j in aborted] or [0]))
    for j in aborted:
        env.log.info("aborted: %s lane %s accepted %s abort %s (lane_busy_o %s) status %s at "
                     "%s, DATA words %d (%d after the abort), reads %d/%d beats", j.label,
                     j.lane, j.accept_cycle, j.abort_cycle, j.abort_lane_busy, j.status,
                     j.status_cycle, j.data_words, j.words_after_abort, j.beats_sent,
                     j.beats_total)
    env.summary("chaos")
    env.finish()
