"""test_chain: CHAIN jobs on every queue at once (unit interfaces, "Chain, tree, key and MAC
channels": Descriptor rules / CHAIN).

Each queue makes one or two midstates with HASH parts (first set, last clear) over a prefix of
0, 1 or 2 blocks, and runs CHAIN jobs from them back to back on the same queue (jobs on one
context run in SQ order). Every chain has a random template (1 byte up to one block with its
padding), a counter of 1 to 4 bytes at one or two random offsets, feedback of 1 to digest bytes
anywhere in the template (overlapping the counter now and then: the counter wins), a random
first counter value (near the wrap of its width now and then), 1, 2 or random steps (255 steps
once for SHA-256 and once for SHAKE256), and the last step's output length 0, a truncation or
any XOF length. Algorithms: SHA-256, SHA-512 and SHAKE256 with each prefix length, and every
other algorithm CHAIN accepts once. Random memory latency and backpressure on all five AXI
channels. The lane monitor checks every placement (a SHA-224/256 CHAIN pairs like HASH;
chains on one midstate run together). Expected outputs from the model, each step recomputed
with hashlib (prefix || T_i); FIRST parts write nothing. Secure-boot: two queues, fewer
chains."""

import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import (chain_item, log_cts_results, midstate_item, random_chain,
                           require_cts)
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs

MAIN_ALGS = ("sha256", "sha512", "shake256")
OTHER_ALGS = ("sha224", "sha384", "sha512_224", "sha512_256", "sha3_224", "sha3_256",
              "sha3_384", "sha3_512", "shake128")


@pyuvm.test()
class test_chain(HceLaneBaseTest):
    SEED = 3301
    MAX_CYCLES = 1_200_000
    STALL_CYCLES = 80_000

    async def main(self):
        env = self.env
        await require_cts(env, tlm.OP_CHAIN)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=(q % 2 == 0))
        # (algorithm, prefix blocks) of each midstate, and the chains that use it
        plan = [(alg, blocks) for alg in MAIN_ALGS for blocks in (0, 1, 2)]
        others = list(OTHER_ALGS) if not self.small else rng.sample(OTHER_ALGS, 3)
        plan += [(alg, rng.randint(0, 2)) for alg in others]
        rng.shuffle(plan)
        per_mid = (2, 4) if not self.small else (1, 2)
        long_done = set()
        items = {q: [] for q in range(nq)}
        slots_per_queue = self.cfg.num_contexts // nq
        used = {q: 0 for q in range(nq)}
        for k, (alg, blocks) in enumerate(plan):
            q = k % nq
            if used[q] >= slots_per_queue:
                # every slot of this queue is taken: a later midstate reuses one (the chains
                # before it on the queue have run by then: SQ order on one context)
                slot = q * slots_per_queue + used[q] % slots_per_queue
            else:
                slot = q * slots_per_queue + used[q]
            used[q] += 1
            prefix = rng.randbytes(blocks * tlm.BLOCK_BYTES[alg])
            items[q].append(midstate_item(q, alg, slot, prefix, rng))
            for _ in range(rng.randint(*per_mid)):
                steps = None
                if alg in ("sha256", "shake256") and alg not in long_done and blocks == 1:
                    steps = 255
                    long_done.add(alg)
                template, cp, out_len = random_chain(rng, alg, steps)
                items[q].append(chain_item(q, alg, slot, template, cp, out_len, rng))
        for alg in ("sha256", "shake256"):
            if alg not in long_done:
                env.sb.error(f"plan error: no 255-step {alg} chain")
        self.count = sum(1 for lst in items.values() for it in lst
                         if it.desc_overrides.get("op") == tlm.OP_CHAIN)
        await self.run_seqs([HceSeqJobs(f"chain_q{q}", items=items[q], rng=rng, max_gap_ns=200)
                             for q in range(nq) if items[q]])
        await self.wait_done()
        log_cts_results(self, [it for lst in items.values() for it in lst])
        chains_ok = sum(1 for lst in items.values() for it in lst
                        if it.expect is not None and it.expect.hash_steps is not None)
        self.logger.info("%d CHAIN jobs, %d predicted and checked step by step", self.count,
                         chains_ok)
        if chains_ok != self.count:
            env.sb.error(f"{self.count - chains_ok} of {self.count} CHAIN jobs were not "
                         f"predicted OK (see the status mismatches)")
