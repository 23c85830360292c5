"""test_tree_pair_random: SHA-224/256 TREE jobs of random leaf counts from 1 to 4,096 under
pairing (cts_tree page, "Pairing"; dispatcher page, TREE jobs).

A few large trees (Datacenter-RoT: leaf counts drawn from 1,025..4,096 and 257..1,024;
Secure-boot: one of 257..1,024) and many small and medium ones (1..256, every count below
TREE_PAIR_LEAVES among them, so both the one-lane and the paired rule run), node lengths 16,
24 and 32, random templates, offsets and prefixes of 0 to 2 blocks, on every queue at once,
with SHA-256 HASH jobs beside them (a small tree pairs with them on one core). Random memory
latency and backpressure. The lane monitor checks every placement (a tree takes lane 0 only; a
tree of TREE_PAIR_LEAVES or more an idle core, lane 1 staying busy while it runs). Every root
is checked against the model and every node against hashlib; the dual-lane share of the
cores' blocks is printed (INFO)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import (log_cts_results, midstate_item, random_tree, require_cts,
                           tree_item)
from hce_job_item import HceJobItem
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs

NODE_LENS = (16, 24, 32)


@pyuvm.test()
class test_tree_pair_random(HceLaneBaseTest):
    SEED = 7707
    MAX_CYCLES = 2_500_000
    STALL_CYCLES = 200_000

    async def main(self):
        env = self.env
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=(q % 2 == 1))
        if self.small:
            counts = [rng.randint(257, 1024)]
            counts += list(range(1, 9)) + [rng.randint(9, 256) for _ in range(4)]
        else:
            counts = [rng.randint(1025, 4096), rng.randint(257, 1024)]
            counts += list(range(1, 9)) + [rng.randint(9, 64) for _ in range(10)]
            counts += [rng.randint(65, 256) for _ in range(4)]
        rng.shuffle(counts)
        items = {q: [] for q in range(nq)}
        slots_per_queue = self.cfg.num_contexts // nq
        mids = {}
        self.count = 0
        for k, n in enumerate(counts):
            q = k % nq
            alg = "sha256" if rng.random() < 0.8 else "sha224"
            key = (q, alg)
            if key not in mids:
                slot = q * slots_per_queue + len([m for m in mids if m[0] == q]) % \
                    slots_per_queue
                prefix = rng.randbytes(rng.randint(0, 2) * tlm.BLOCK_BYTES[alg])
                items[q].append(midstate_item(q, alg, slot, prefix, rng))
                for m, s in list(mids.items()):
                    if m[0] == q and s == slot:
                        del mids[m]
                mids[key] = slot
            nl = min(rng.choice(NODE_LENS), tlm.DIGEST_BYTES[alg])
            template, tp = random_tree(rng, alg, n, nl)
            items[q].append(tree_item(env, q, alg, mids[key], template, rng.randbytes(n * nl),
                                      tp, out_len_zero=rng.random() < 0.5, rng=rng))
            self.count += 1
            # a SHA-256 HASH job now and then, to pair beside the small trees
            if rng.random() < 0.5:
                h = HceJobItem(f"hash_q{q}_{k}")
                h.queue = q
                h.alg = "sha256"
                h.msg = rng.randbytes(rng.randint(0, 700))
                items[q].append(h)
        await self.run_seqs([HceSeqJobs(f"tree_q{q}", items=items[q], rng=rng, max_gap_ns=100)
                             for q in range(nq) if items[q]])
        await self.wait_done()
        log_cts_results(self, [it for lst in items.values() for it in lst])
        ok = sum(1 for lst in items.values() for it in lst
                 if it.desc_overrides.get("op") == tlm.OP_TREE and it.expect is not None and
                 it.expect.hash_steps is not None)
        self.logger.info("%d TREE jobs (leaf counts %s), %d predicted OK and checked node by "
                         "node", self.count, sorted(counts), ok)
        if ok != self.count:
            env.sb.error(f"{self.count - ok} of {self.count} TREE jobs were not predicted OK")
