"""test_vfy_pairing: SHA-224/256 copies pair like other jobs (datacenter_rot_verify;
doc/units/verify.rst, Selection and placement, Pairing).

Phase 1, DYNAMIC: SHA-224 and SHA-256 jobs of 0 to 4 KiB (and a few SHA-512 and SHA3 jobs) on
every queue at once; queues 0 to 3 have the VERIFY policy, 4 to 7 run unverified. Counted from
the core-command channel and the core-job takes (hce_vfy_monitor): paired CORE_BLOCK commands
whose two lanes run a copy and a copy, a copy and another job's primary, a copy and an
unverified job. Each kind of copy pairing must occur (the specification allows all three under
DYNAMIC); a copy never pairs with its own primary (the copy runs on another core).
Phase 2, RESERVED on core 3 with every queue VERIFY: only copies reach core 3, so every paired
command on core 3 runs two copies, and there must be some.
Every digest against the model; the monitor's placement checks on every verified job."""

import random

import pyuvm

from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_vfy_base_test import HceVfyBaseTest

RCORE = 3


@pyuvm.test()
class test_vfy_pairing(HceVfyBaseTest):
    SEED = 7474
    MAX_CYCLES = 1_500_000

    def _items(self, rng, n, verified_queues):
        per_q = {q: [] for q in range(self.cfg.num_queues)}
        for i in range(n):
            q = i % self.cfg.num_queues
            alg = rng.choice(("sha256", "sha224", "sha256", "sha224", "sha256", "sha512",
                              "sha3_256"))
            it = make_item(rng, q, alg, rng.choice((rng.randint(0, 200), rng.randint(500, 4096),
                                                    4096)))
            per_q[q].append(self.mark(it, q in verified_queues, False))
        return per_q

    async def main(self):
        env = self.env
        sb = env.sb
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q % 2 == 0))
        for q in range(4):
            await self.set_policy(q, True)
        mon = self.vmon
        await self.set_mode(False)
        per_q = self._items(rng, 96, range(4))
        await self.run_seqs([HceSeqJobs(f"pair_q{q}", items=per_q[q], rng=rng)
                             for q in range(nq)])
        await self.wait_done()
        self.note_submitted()
        p1 = dict(mon.pair_roles)
        self.logger.info("DYNAMIC: paired CORE_BLOCK commands by lane roles %s", p1)
        for pair in (("copy", "copy"), ("copy", "primary"), ("copy", "plain")):
            if not p1.get(pair):
                sb.error(f"DYNAMIC: no paired CORE_BLOCK command with lanes {pair[0]} and "
                         f"{pair[1]} ({p1})")
        self.record_perf(f"INFO dynamic_pairs {p1}")
        # RESERVED on core 3, every queue verified
        for q in range(4, nq):
            await self.set_policy(q, True)
        await self.set_mode(True, RCORE)
        before = dict(mon.pair_roles_core)
        per_q = self._items(rng, 40, range(nq))
        await self.run_seqs([HceSeqJobs(f"res_q{q}", items=per_q[q], rng=rng)
                             for q in range(nq)])
        await self.wait_done()
        self.note_submitted()
        res = {k: v - before.get(k, 0) for k, v in mon.pair_roles_core.items()
               if v - before.get(k, 0)}
        self.logger.info("RESERVED core %d: paired CORE_BLOCK commands by core and lane roles "
                         "%s", RCORE, res)
        on_r = {k: v for k, v in res.items() if k[0] == RCORE}
        if not on_r.get((RCORE, "copy", "copy")):
            sb.error(f"RESERVED: no paired CORE_BLOCK of two copies on core {RCORE} ({res})")
        bad = {k: v for k, v in on_r.items() if k[1:] != ("copy", "copy")}
        if bad:
            sb.error(f"RESERVED: paired commands on core {RCORE} with a non-copy lane: {bad}")
        self.record_perf(f"INFO reserved_pairs {res}")
