"""test_tree: TREE jobs on every queue at once (unit interfaces, "Chain, tree, key and MAC
channels": Descriptor rules / TREE).

Leaf counts 1, 2, 3, 4, 5, 7, 8, 9, 16, 31, 33, 64, 100 and 255 (one leaf: the leaf itself is
the root, no hash; others odd, even and powers of two, so the left-balanced shape of RFC 6962
section 2.1 with folds of every depth), node lengths 16, 24, 32 and 64 (64 where the digest
has it), SHA-256, SHA-512 and SHAKE256 with midstates of 0, 1 or 2 prefix blocks made by HASH
parts (first set, last clear) on the same queue, templates of random length with the children,
height byte and 32-bit index at random offsets (height and index unused now and then),
out_len 0 or node_len, random buffer offsets. No limit is set (stack_limit 0, EREG_TREE_LIMIT
0): these trees stay on chip. Random memory latency and backpressure on all five AXI
channels. The lane monitor checks every placement (a TREE job takes lane 0 of a core with
both lanes idle, never a pair). The root is checked against the model, every node against
hashlib. The 4,096-leaf
tree is test_tree_perf's (one 4,096-leaf tree in the default set). Secure-boot: two queues,
fewer trees."""

import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import (log_cts_results, midstate_item, random_tree, require_cts,
                           tree_item)
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs

ALGS = ("sha256", "sha512", "shake256")
LEAF_COUNTS = (1, 2, 3, 4, 5, 7, 8, 9, 16, 31, 33, 64, 100, 255)
NODE_LENS = (16, 24, 32, 64)


@pyuvm.test()
class test_tree(HceLaneBaseTest):
    SEED = 4401
    MAX_CYCLES = 1_500_000
    STALL_CYCLES = 100_000

    async def main(self):
        env = self.env
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=(q % 2 == 1))
        counts = list(LEAF_COUNTS)
        if self.small:
            counts = [1, 2, 3, 5, 8, 33, 64]
        trees = []
        for k, n in enumerate(counts):
            alg = ALGS[k % len(ALGS)]
            lens = [x for x in NODE_LENS if x <= tlm.DIGEST_BYTES[alg]]
            trees.append((alg, n, lens[k % len(lens)]))
        # every node length on every algorithm at least once
        for alg in ALGS:
            for nl in NODE_LENS:
                if nl <= tlm.DIGEST_BYTES[alg] and not any(a == alg and x == nl
                                                           for a, _, x in trees):
                    trees.append((alg, rng.choice((6, 11, 17)), nl))
        rng.shuffle(trees)
        items = {q: [] for q in range(nq)}
        slots_per_queue = self.cfg.num_contexts // nq
        mids = {}
        self.count = 0
        for k, (alg, n, nl) in enumerate(trees):
            q = k % nq
            # one midstate per (queue, algorithm); several trees read it
            key = (q, alg)
            if key not in mids:
                slot = q * slots_per_queue + len([m for m in mids if m[0] == q]) % \
                    slots_per_queue
                blocks = rng.randint(0, 2)
                prefix = rng.randbytes(blocks * tlm.BLOCK_BYTES[alg])
                items[q].append(midstate_item(q, alg, slot, prefix, rng))
                for m, s in list(mids.items()):
                    if m[0] == q and s == slot:
                        del mids[m]   # the slot now holds the new midstate
                mids[key] = slot
            template, tp = random_tree(rng, alg, n, nl)
            leaves = rng.randbytes(n * nl)
            items[q].append(tree_item(env, q, alg, mids[key], template, leaves, tp,
                                      out_len_zero=rng.random() < 0.5, rng=rng))
            self.count += 1
        await self.run_seqs([HceSeqJobs(f"tree_q{q}", items=items[q], rng=rng, max_gap_ns=200)
                             for q in range(nq) if items[q]])
        await self.wait_done()
        log_cts_results(self, [it for lst in items.values() for it in lst])
        ok = sum(1 for lst in items.values() for it in lst
                 if it.desc_overrides.get("op") == tlm.OP_TREE and it.expect is not None and
                 it.expect.hash_steps is not None)
        self.logger.info("%d TREE jobs, %d predicted OK and checked node by node", self.count, ok)
        if ok != self.count:
            env.sb.error(f"{self.count - ok} of {self.count} TREE jobs were not predicted OK")
