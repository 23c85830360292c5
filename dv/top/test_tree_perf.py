"""test_tree_perf: two 4,096-leaf SHA-256 trees (Secure-boot: 1,024 leaves) after a one-block
prefix midstate, no spill, 20-cycle memory, no backpressure, each a paired tree (both lanes of
its core):
  * two-block node template: 32-byte nodes, a 72-byte template (children at 0, height byte at
    64, index at 68);
  * one-block node template: 16-byte nodes, a 54-byte template of 22 address bytes (height
    byte at 17, index at 18..21, as SLH-DSA's compressed SHA-256 address) and the two
    children at 22.

Figures: eclk per node, from the TREE job's handshake into its cluster to its STATUS word
entering the output FIFO, divided by the nodes; and the dual-lane share of the tree's blocks,
from the lane monitor's CORE_BLOCK count on the tree's core while it ran (a command with both
lanes in its mask counts two blocks run paired). Acceptance at Datacenter-RoT for the
two-block template: at most 90 eclk per node and at least 90 % of the blocks paired (checked
here; the one-block figures and Secure-boot are INFO). The roots are checked against the
model and every node against hashlib."""

import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import completed_status, midstate_item, require_cts, tree_item
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

MEM_LAT = 18
NODE_ECLK_MAX = 90.0
PAIR_SHARE_MIN = 0.90


@pyuvm.test()
class test_tree_perf(HceLaneBaseTest):
    SEED = 9902
    MAX_CYCLES = 4_000_000
    STALL_CYCLES = 2_400_000

    async def main(self):
        env = self.env
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(MEM_LAT, MEM_LAT), wr=(MEM_LAT, MEM_LAT))
        mem.set_backpressure(0, 0, 0, 0, 0)
        rng = random.Random(self.SEED)
        await env.driver.setup_queue(0, sq_log2=4, cq_log2=4, irq_mode=False)
        n = 4096 if not self.small else 1024
        mid = midstate_item(0, "sha256", 0, rng.randbytes(64))
        await self.run_seqs([HceSeqJobs("mid", items=[mid], rng=rng)])
        await wait_completed(env, mid)
        shapes = (("two_block", 72, 32, 0, 64, 68, True),
                  ("one_block", 54, 16, 22, 17, 18, False))
        for name, tl, nl, co, ho, io, accept in shapes:
            tp = tlm.HceTreeParams(leaf_count=n, child_off=co, height_off=ho, index_off=io,
                                   node_len=nl)
            it = tree_item(env, 0, "sha256", 0, rng.randbytes(tl), rng.randbytes(nl * n), tp)
            await self.run_seqs([HceSeqJobs(f"tree_{name}", items=[it], rng=rng)])
            await wait_completed(env, it)
            await self.wait_done()
            self._figure(it, n, name, tl, accept and not self.small)

    def _figure(self, it, n, name, tl, accept):
        sb = self.env.sb
        st = completed_status(self.env, it)
        tag = f"tree_{n}_leaves_sha256_{name}_{tl}B"
        if st != tlm.ST_OK:
            self.record_perf(f"{tag}_eclk_per_node=none INFO (the TREE job ended "
                             f"{tlm.STATUS_NAME.get(st)})")
            sb.error(f"tree rate ({name}): the TREE job did not complete OK, no figure")
            return
        mon = self.lanemon
        runs = mon.runs.get(it.tag)
        if not runs or runs[-1]["end"] is None:
            sb.error(f"tree rate ({name}): the TREE job has no run from dispatch to STATUS in "
                     "the lane monitor")
            return
        r = runs[-1]
        span = r["end"] - r["start"]
        nodes = n - 1
        blocks = [m for cy, m in mon.block_log.get(r["core"], [])
                  if r["start"] <= cy <= r["end"]]
        paired = sum(1 for m in blocks if m == 3)
        single = len(blocks) - paired
        share = 2 * paired / (2 * paired + single) if blocks else 0.0
        per_node = span / nodes
        target = (f"target <= {NODE_ECLK_MAX:.0f} eclk per node and >= "
                  f"{100 * PAIR_SHARE_MIN:.0f}% paired" if accept else "INFO")
        self.record_perf(f"{tag}_eclk_per_node={per_node:.1f} total_eclk={span} nodes={nodes} "
                         f"core={r['core']} dual_lane_share={100 * share:.1f}% (blocks "
                         f"{2 * paired} paired, {single} single) {target} (engine-side eclk "
                         f"from the TREE dispatch to its STATUS word)")
        if accept:
            if per_node > NODE_ECLK_MAX:
                sb.error(f"tree rate ({name}): {per_node:.1f} eclk per node, target at most "
                         f"{NODE_ECLK_MAX:.0f}")
            if share < PAIR_SHARE_MIN:
                sb.error(f"tree rate ({name}): {100 * share:.1f}% of the blocks paired, target "
                         f"at least {100 * PAIR_SHARE_MIN:.0f}%")
