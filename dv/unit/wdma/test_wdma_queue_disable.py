"""Queue disable with completions in flight (register map, "Queue rules"; write DMA and
completion writer specification): clearing a queue's enable does not stop its completions. The
records of its jobs and direct completions in flight are written at its CQ tail as usual (the
completion writer keeps the tail and phase while the queue is disabled), and every other queue
keeps completing meanwhile. Once nothing of the queue is in flight, software may move its ring
(new CQ base and size) and enable it again: its tail restarts at 0 with phase 1, so its next
records land at the start of the new ring.

Each round disables one queue at a moment when it has a job running and, where possible, a
record write waiting for BRESP, and queues one direct completion of that queue behind the
disable (one the queue manager's launch stage still held). No job or direct completion of a
disabled queue starts after that, as with the queue manager. The environment's checks (record
address from the model's tail, cq_tail every cycle, events in BRESP order) stay on throughout.
"""

import cocotb

from tb_wdma import ADDR_W, NUM_QUEUES, BB, Job, WdmaEnv, small_config

PROGRESS_LIMIT = 3000     # cycles without any record BRESP before the test fails


def length_fn(rng):
    return rng.choice([0, rng.randint(1, 64), rng.randint(64, 400)])


class DisableEnv(WdmaEnv):
    def __init__(self, dut, seed, **kw):
        super().__init__(dut, seed, **kw)
        self.off = set()              # disabled queues
        self.favour = None            # queue that gets a third of the new jobs
        self.reenable_at = None       # cycle whose sample saw the enable: model restarts then
        self.reenable_q = None
        self.old_rings = []           # (base, entries) of rings left by a restart
        self.rec_b_by_q = [0] * NUM_QUEUES
        self.last_b = 0
        self.actions = []             # software writes, applied in the next drive phase

    # -- queue manager behaviour: nothing of a disabled queue starts -------------------------
    def allowed_queue(self):
        if self.favour is not None and self.rng.random() < 0.33:
            return self.favour
        return self.rng.choice([q for q in range(NUM_QUEUES) if q not in self.off])

    def start_job(self):
        before = self.jt_pending
        super().start_job()
        job = self.jt_pending
        if job is None or job is before:
            return
        want = job.queue
        if want in self.off or (self.favour is not None and self.rng.random() < 0.33):
            want = self.allowed_queue()
        if want != job.queue:
            job.queue = want
            job.sq_idx = self.sq_idx[want]
            self.sq_idx[want] = (self.sq_idx[want] + 1) & 0xFFFF

    def drive(self):
        if not self.dcpl_valid and self.dcpl_plan:
            d = self.dcpl_plan[0]
            if d["queue"] in self.off and not d.get("behind_disable"):
                d["queue"] = self.allowed_queue()
        super().drive()
        for act in self.actions:
            act()
        self.actions = []

    # -- bookkeeping --------------------------------------------------------------------------
    def record_bresp(self, burst):
        super().record_bresp(burst)
        self.rec_b_by_q[burst["id"] & 0xF] += 1
        self.last_b = self.cycle
        kind, ent, _ = burst["ent"]
        if kind == "dir":
            ent["bresp"] = True

    def owed(self, q):
        """Completions of queue q that are not yet written (job running, direct completion
        planned or sent without its record's BRESP)."""
        if any(j.queue == q for j in self.running.values()):
            return True
        if any(d["queue"] == q and d.get("behind_disable") for d in self.dcpl_plan):
            return True
        return any(isinstance(e, dict) and e["queue"] == q and not e.get("bresp")
                   for e in self.tag_map.values())

    def record_in_flight(self, q):
        return any(b["cls"] == 1 and (b["id"] & 0xF) == q
                   for dq in self.axi.b_q.values() for b in dq)

    def edge(self, s):
        super().edge(s)
        if self.reenable_at is not None and self.cycle == self.reenable_at + 1:
            # The sample of the enable cycle still showed the old tail; from the next one on
            # the ring restarts (tail 0, phase 1).
            q = self.reenable_q
            self.tail[q] = 0
            self.iss[q] = 0
            self.phase[q] = 1
            self.reenable_at = None

    # -- software actions (run from drive(), where inputs may be written) --------------------
    def set_enables(self):
        self.dut.q_enable_i.value = ((1 << NUM_QUEUES) - 1) & ~sum(1 << q for q in self.off)

    def enable(self, q):
        self.off.discard(q)
        self.set_enables()
        self.reenable_at = self.cycle
        self.reenable_q = q
        self.favour = q

    def set_ring(self, q, base, log2):
        self.cq_base[q] = base
        self.cq_log2[q] = log2
        self.dut.cq_base_i.value = sum(b << (i * ADDR_W) for i, b in enumerate(self.cq_base))
        self.dut.cq_log2_i.value = sum(v << (i * 4) for i, v in enumerate(self.cq_log2))


async def run_round(env, dut, q, new_base):
    """One disable / drain / move / enable round on queue q."""
    # After some traffic, wait for a job of q to be running, preferably with a record of q
    # waiting for BRESP.
    for _ in range(150):
        await env.step()
    start = env.cycle
    while True:
        await env.step()
        running = any(j.queue == q for j in env.running.values())
        if running and (env.record_in_flight(q) or env.cycle - start > 1500):
            break
        assert env.cycle - start < 20_000, f"queue {q}: no job of it ever ran"
    had_record = env.record_in_flight(q)
    env.off.add(q)
    env.actions.append(env.set_enables)
    env.dcpl_plan.appendleft({"queue": q, "status": 0x0F, "detail": 0x1234,
                              "behind_disable": True})
    env.total += 1
    t_off = env.cycle
    others_before = sum(env.rec_b_by_q) - env.rec_b_by_q[q]
    own_before = env.rec_b_by_q[q]
    dut._log.info("cycle %d: queue %d disabled (record in flight %s, jobs of it running %d)",
                  t_off, q, had_record, sum(1 for j in env.running.values() if j.queue == q))
    # Drain: every owed completion of q is written into its ring, others keep completing.
    while env.owed(q) or env.record_in_flight(q):
        await env.step()
        assert env.cycle - env.last_b < PROGRESS_LIMIT, (
            f"no record written for {PROGRESS_LIMIT} cycles with queue {q} disabled: "
            f"{env.completed}/{env.total} done")
    own = env.rec_b_by_q[q] - own_before
    others = sum(env.rec_b_by_q) - env.rec_b_by_q[q] - others_before
    dut._log.info("cycle %d: queue %d drained: %d of its records and %d of other queues "
                  "written while it was disabled", env.cycle, q, own, others)
    assert own >= 2, f"queue {q}: only {own} records written while disabled"
    assert others > 0, "no other queue completed while a queue was disabled"
    # Idle and disabled for a while: cq_tail stays where the last record left it (the
    # environment compares it with the model's tail every cycle).
    for _ in range(env.rng.randint(20, 80)):
        await env.step()
    # Move the ring, then enable: the tail restarts at 0 with phase 1.
    env.old_rings.append((env.cq_base[q], 1 << env.cq_log2[q]))
    env.actions.append(lambda: env.set_ring(q, new_base, 2))
    await env.step()
    await env.step()
    env.actions.append(lambda: env.enable(q))
    await env.step()
    dut._log.info("cycle %d: queue %d enabled again with its CQ at %#x", env.cycle, q, new_base)
    after = env.rec_b_by_q[q]
    start = env.cycle
    # Enough records of the new ring to wrap it once (4 entries): phase flips as on a new ring.
    while env.rec_b_by_q[q] - after < 6:
        await env.step()
        assert env.cycle - start < 60_000, f"queue {q}: too few records after the enable"
        assert env.job_plan or env.running or env.dcpl_plan, "job plan ran out"
    env.favour = None


@cocotb.test()
async def test_wdma_queue_disable(dut):
    env = DisableEnv(dut, seed=0x5EED_0106, aw_ready_p=0.8, w_ready_p=0.8, lat=(20, 90))
    await env.start()
    env.plan_jobs(120 if small_config() else 260, length_fn)
    env.plan_direct(6 if small_config() else 16)
    rounds = [0, NUM_QUEUES - 1]
    for i, q in enumerate(rounds):
        await run_round(env, dut, q, 0x0000_3000_0000 + i * 0x1_0000 + q * 0x100)
    # The rest of the plan with every queue enabled, then the environment's final checks.
    limit = env.cycle + 400_000
    while env.completed < env.total:
        await env.step()
        assert env.cycle < limit, f"watchdog: {env.completed}/{env.total} completions"
    for _ in range(30):
        await env.step()
    for k in env.got:
        assert env.got[k] == env.exp[k], (f"{k}: got {len(env.got[k])} events, expected "
                                          f"{len(env.exp[k])}")
    for job in env.jobs:
        assert job.record_seen, f"job {job.jid} without a record"
    rings = [(env.cq_base[q], 1 << env.cq_log2[q]) for q in range(NUM_QUEUES)] + env.old_rings
    for a in env.axi.mem:
        job = env.beat_owner.get(a // BB)
        in_cq = any(base <= a < base + 16 * n for base, n in rings)
        assert in_cq or (isinstance(job, Job) and job.dst <= a < job.dst + len(job.data)), (
            f"stray write at {a:#x}")
    dut._log.info("%d jobs, %d completions, %d cycles", len(env.jobs), env.total, env.cycle)
