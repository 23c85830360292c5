"""Aborts inside session parts (lane 0, every algorithm, SQUEEZE parts, resident parts after a
part that completed): an abort at a random cycle of the part, from its acceptance through the
restore, the absorption, the output and the save. A part ends ABORTED with no context word
written, or ST_OK when the abort came too late: a saving part once its first WRITE was offered
(the abort acts one cycle after abort_i; from the first write on the save completes), any
part when the abort raced its STATUS word (abort_i at most three cycles before the STATUS
word transfers with the output always ready: the abort acts in the cycle the word loads). An aborted part is
submitted again (restoring, since the kill cleared the kept state) and the session continues;
every later part's output is checked against the model over the whole message, so a part
that saved anything after an abort, or a restore of a half-written slot, shows up as a wrong
digest."""

import cocotb

import hce_hash_model as model
from cluster_env import ClusterEnv
from cluster_job import ClusterJob
from hce_codes import CTX_OP_WRITE, ST_ABORTED, ST_OK
from sessions import check_ctx_traffic, saves_context, session_parts

ALGS = ["sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256", "sha3_224",
        "sha3_256", "sha3_384", "sha3_512", "shake128", "shake256", "cshake128", "cshake256"]


class AbortAt:
    """abort_i of lane 0 at a chosen cycle."""

    def __init__(self, env):
        self.env = env
        self.at = None

    def reset(self):
        self.at = None

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.at is not None and cycle >= self.at:
            self.at = None
            self.env.abort(0)


def clone(job, resident):
    j = ClusterJob(job.alg, job.msg, job.out_field, job.n, job.s, flags=job.flags,
                   label=job.label + " again", expected=job.expected,
                   first_chunk=job.first_chunk, slot=job.slot, resident=resident)
    j.force_lane = 0
    return j


@cocotb.test()
async def test_cluster_session_abort(dut):
    # Output always ready, so the STATUS word transfers three cycles after a load in the cycle
    # the abort acts (abort register, status register, output register).
    env = ClusterEnv(dut, seed=6060, job_gap_prob=0.0, watchdog_cycles=3_000_000,
                     out_ready_prob=1.0)
    stop = env.loop.add(AbortAt(env))
    await env.start()
    rng = env.rng
    rb = rng.randbytes
    counts = {"aborted": 0, "late": 0, "clean": 0}
    for k in range(40):
        alg = ALGS[k % len(ALGS)]
        xof = model.is_xof(alg)
        b = model.block_bytes(alg)
        sizes = [rng.randrange(0, 2 * b) for _ in range(rng.randrange(2, 5))]
        sqz = [rng.randrange(1, 2 * b) for _ in range(rng.randrange(0, 3))] if xof else ()
        parts = session_parts(alg, [rb(x) for x in sizes], rng.randrange(1, 200) if xof
                              else None, sqz, slot=k % 64,
                              n=rb(rng.randrange(12)) if alg.startswith("cshake") else b"",
                              lane=0)
        kept = False  # lane 0 keeps this session's context (the last part completed)
        for part in parts:
            job = clone(part, int(kept and not part.first and rng.random() < 0.5))
            while True:
                job.label = f"{part.label} (attempt, resident {job.resident})"
                env.submit([job])
                if rng.random() < 0.75:
                    stop.at = env.loop.cycle + rng.randrange(0, 250)
                await env.loop.wait_for(env.all_done, 200_000, job.label)
                stop.at = None
                await env.loop.cycles(4)
                check_ctx_traffic(env, job)
                if job.status not in (ST_OK, ST_ABORTED):
                    env.loop.error(f"{job.label}: ended {job.status} after an abort")
                    break
                if job.abort_cycle is None:
                    counts["clean"] += 1
                    kept = job.status == ST_OK and saves_context(job)
                    break
                raced = job.status_cycle - job.abort_cycle <= 3
                first_wr = [c for c, op, slot in env.ctx.offers
                            if op == CTX_OP_WRITE and slot == job.slot and
                            job.accept_cycle <= c <= job.status_cycle]
                if job.status == ST_OK:
                    late = saves_context(job) and first_wr and job.abort_cycle >= first_wr[0] - 1
                    if not (late or raced or not job.abort_lane_busy):
                        env.loop.error(f"{job.label}: OK although abort_i reached the busy lane "
                                       f"at cycle {job.abort_cycle} (first WRITE offered at "
                                       f"{first_wr[:1]}, STATUS at {job.status_cycle})")
                    counts["late"] += 1
                    kept = saves_context(job)
                    break
                if saves_context(job) and first_wr and job.abort_cycle >= first_wr[0] - 1:
                    env.loop.error(f"{job.label}: ABORTED by abort_i at cycle "
                                   f"{job.abort_cycle} after its save's first WRITE (offered "
                                   f"at {first_wr[0]})")
                counts["aborted"] += 1
                kept = False
                job = clone(part, 0)
    env.log.info("session parts: %s", counts)
    if counts["aborted"] < 20 or counts["late"] < 3:
        env.loop.error(f"too few aborted or late-aborted parts: {counts}")
    env.summary("session aborts")
    env.finish()
