"""test_tree_perf: one 4,096-leaf SHA-256 tree (Secure-boot: 1,024 leaves), 32-byte nodes, a
one-block prefix midstate, a 72-byte template (children at 0, height byte at 64, index at 68),
no spill (13 live entries), 20-cycle memory, no backpressure.

Figures (INFO; the requirements state no tree target): eclk per node, from the TREE job's
handshake into its cluster to its STATUS word entering the output FIFO, divided by the 4,095
nodes; and the dual-lane share of the tree's blocks, from the lane monitor's CORE_BLOCK count on
the tree's core while it ran (a command with both lanes in its mask counts two blocks run
paired). The root is checked against the model and every node against hashlib, so this is also
the default set's 4,096-leaf tree."""

import random

import pyuvm

import hce_tlm as tlm
from hce_cts_items import completed_status, midstate_item, require_cts, tree_item
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

MEM_LAT = 18


@pyuvm.test()
class test_tree_perf(HceLaneBaseTest):
    SEED = 9902
    MAX_CYCLES = 2_500_000
    STALL_CYCLES = 2_400_000

    async def main(self):
        env = self.env
        sb = env.sb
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
        tp = tlm.HceTreeParams(leaf_count=n, child_off=0, height_off=64, index_off=68,
                               node_len=32)
        it = tree_item(env, 0, "sha256", 0, rng.randbytes(72), rng.randbytes(32 * n), tp)
        await self.run_seqs([HceSeqJobs("tree", items=[it], rng=rng)])
        await wait_completed(env, it)
        await self.wait_done()
        st = completed_status(env, it)
        if st != tlm.ST_OK:
            self.record_perf(f"tree_{n}_leaves_sha256_eclk_per_node=none INFO (the TREE job "
                             f"ended {tlm.STATUS_NAME.get(st)})")
            sb.error("tree rate: the TREE job did not complete OK, no figure")
            return
        mon = self.lanemon
        runs = mon.runs.get(it.tag)
        if not runs or runs[-1]["end"] is None:
            sb.error("tree rate: the TREE job has no run from dispatch to STATUS in the lane "
                     "monitor")
            return
        r = runs[-1]
        span = r["end"] - r["start"]
        nodes = n - 1
        blocks = [m for cy, m in mon.block_log.get(r["core"], [])
                  if r["start"] <= cy <= r["end"]]
        paired = sum(1 for m in blocks if m == 3)
        single = len(blocks) - paired
        share = 2 * paired / (2 * paired + single) if blocks else 0.0
        self.record_perf(f"tree_{n}_leaves_sha256_eclk_per_node={span / nodes:.1f} INFO "
                         f"total_eclk={span} nodes={nodes} core={r['core']} "
                         f"dual_lane_share={100 * share:.1f}% (blocks {2 * paired} paired, "
                         f"{single} single) INFO (engine-side eclk from the TREE dispatch to "
                         f"its STATUS word)")
