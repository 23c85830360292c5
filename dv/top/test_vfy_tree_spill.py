"""test_vfy_tree_spill: verified spilling TREE jobs (datacenter_rot_verify; doc/units/verify.rst,
TREE: "the spill bursts of both runs are compared like output bursts ... and only the
primary's are written, to the one scratch buffer of the descriptor. Both runs then read the
entry back through one LEAD/FOLLOW spill read ... A test with a stack limit of 2 shows the
spill compare working").

Pairs of identical TREE jobs (same midstate, template, leaves and parameters, stack_limit 2,
each with its own scratch buffer): one on queue 0 (VERIFY policy), its twin on queue 2
(unverified); SHA-256, SHA-512 and SHAKE256, node lengths 16 to 64, 17 to 64 leaves.
Checks: both ST_OK with the model's root (every node against hashlib, scoreboard); the verified
job's spill writes (ID class 2, one 64-byte entry each, inside its scratch buffer) are as many
as its unverified twin's (the copy's spill bursts are never written) and at least the model's
certain spill depths; every written entry's bytes equal the twin's entry at the same scratch
offset; the monitor's placement checks. A hang (a spill that is never answered) fails the test
by the watchdog's stall limit.
Until the spill compare and the copy's spill count are built (unit page, Not built) this test
is not expected to pass."""

import copy
import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import midstate_item, random_tree, tree_item
from hce_seq_jobs import HceSeqJobs
from hce_vfy_base_test import HceVfyBaseTest

CASES = (("sha256", 32, 17), ("sha256", 16, 40), ("sha512", 64, 33), ("shake256", 32, 64),
         ("sha512", 32, 25))


@pyuvm.test()
class test_vfy_tree_spill(HceVfyBaseTest):
    SEED = 7878
    MAX_CYCLES = 800_000
    STALL_CYCLES = 40_000

    def _spill_writes(self, awid, writes, resp, cycle):
        if (awid >> 4) != 2:
            return
        for a, d in writes:
            for lo, hi in self.scratch:
                if lo <= a < hi:
                    self.spills.setdefault(lo, []).append((a - lo, bytes(d)))

    async def main(self):
        env = self.env
        sb = env.sb
        rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        env.model.sessions_supported = True
        for q in (0, 2):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4)
        await self.set_policy(0, True)
        self.scratch = []
        self.spills = {}
        mem.write_callbacks.append(self._spill_writes)
        per_q = {0: [], 2: []}
        twins = []
        for k, (alg, nl, n) in enumerate(CASES):
            prefix = rng.randbytes(rng.randint(0, 1) * tlm.BLOCK_BYTES[alg])
            template, tp = random_tree(rng, alg, n, nl)
            leaves = rng.randbytes(n * nl)
            pair = []
            for q, slot in ((0, 20 + k), (2, 40 + k)):
                per_q[q].append(self.mark(midstate_item(q, alg, slot, prefix, rng), q == 0,
                                          False))
                tq = copy.copy(tp)
                tq.stack_limit = 2
                tq.scratch_addr = 0
                it = tree_item(env, q, alg, slot, template, leaves, tq, rng=rng)
                s_max, _ = tlm.tree_spill_plan(n, 2)
                self.scratch.append((tq.scratch_addr,
                                     tq.scratch_addr + tlm.SPILL_ENTRY_BYTES * s_max))
                per_q[q].append(self.mark(it, q == 0, False))
                pair.append(it)
            twins.append(pair)
        await self.run_seqs([HceSeqJobs(f"tree_q{q}", items=per_q[q], rng=rng)
                             for q in (0, 2)])
        await self.wait_done()
        self.note_submitted()
        for vit, uit in twins:
            sv = self.spills.get(vit.cts_params.scratch_addr, [])
            su = self.spills.get(uit.cts_params.scratch_addr, [])
            _, must = tlm.tree_spill_plan(vit.cts_params.leaf_count, 2)
            if len(sv) != len(su) or len(su) < must:
                sb.error(f"{vit}: {len(sv)} spill writes of the verified job, {len(su)} of its "
                         f"unverified twin (at least {must} expected; the copy's are never "
                         f"written)")
            if sorted(sv) != sorted(su):
                sb.error(f"{vit}: the verified job's spilled entries differ from its twin's")
        self.logger.info("spill writes per pair (verified, unverified): %s",
                         [(len(self.spills.get(v.cts_params.scratch_addr, [])),
                           len(self.spills.get(u.cts_params.scratch_addr, []))) for v, u in twins])
