"""test_midstate_parity: parity of the core's midstate store (RAM_MIDSTATE injection).

Each row saves a midstate of one block on a fresh slot, keeps every core but one busy with long
SHA-512 jobs (hce_midstate.hold_other_cores), arms REG_INJECT with RAM_MIDSTATE and the free
core (INJECT_BITS bit a = midstate word, bit b = data bit, double also bit b ^ 32) and submits
the target: a CHAIN or TREE job on that slot. The flip lands on the word's write by the
target's first restore (INJECT arm clears). The second pass finds the midstate in error:

* one group (single): the pass starts from a reload of the midstate from the context store; the
  job completes with the model's output without a retry of the job (no ST_RETRY status: every
  CHAIN step after the first is a direct-feedback step, whose CORE_INIT patches the block from
  the previous step's output before the reload's restore rewrites H or the state);
  CORR_CNT[RAM_MIDSTATE] corrected + 1; no error-log record; the target reads the context store twice (two restores, counted on the engine-side
  request ports; a SHA-224/256 tree of 8 leaves or more runs on both lanes, whose second lane
  restores its half at its first pass too: three);
* two groups (double into a 64-bit SHA-2 or Keccak midstate): the job ends ST_STATE_PARITY,
  detail = both halves, the word, DET_PAR_MID_BIT; no output; uncorrectable + 1; one error-log
  record naming RAM_MIDSTATE with the word as address; one restore;
* a flip into the half that a SHA-224/256 restore does not write (the other lane's half) is
  lost: fired, the job completes, nothing counted, one restore. A double into a SHA-224/256
  midstate is therefore a single for its lane. Which half the target's lane owns is known only
  once it runs, so these rows decide the expected counts from the lane it ran on.

Rows: SHA-256 CHAIN single, SHA-256 CHAIN with the flip in the other half, SHA-512 CHAIN single
and double, SHAKE256 CHAIN single (a word above 7, Keccak only) and double, SHA3-256 TREE single,
SHA-256 TREE double. The other cores' jobs and later jobs complete correctly; the counters are
checked after every row. A second midstate error in the same job (after one reload) cannot be
placed from the CSRs in time (the reload follows the first fire within one step): the cluster
unit bench places it (test_cluster_mid_parity)."""

import random

TREE_PAIR_LEAVES = 8  # tree sequencer page, Pairing: the smallest SHA-224/256 tree on two lanes

import pyuvm

import hce_tlm as tlm
from hce_cts_items import chain_item, midstate_item, random_chain, random_tree, require_cts, \
    tree_item
from hce_lane_base_test import HceLaneBaseTest
from hce_lane_monitor import ST_RETRY
from hce_midstate import HceCtxReadMonitor, hold_other_cores, mid_detail


@pyuvm.test()
class test_midstate_parity(HceLaneBaseTest):
    SEED = 7331
    MAX_CYCLES = 1_500_000

    async def main(self):
        env = self.env
        await require_cts(env, tlm.OP_CHAIN)
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        self.rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4)
        self.q = 0
        self.fill_q = list(range(1, nq)) or [0]
        await self.clear_counters()
        self.mon = HceCtxReadMonitor(env.dut, self.cfg)
        self.mon.start()
        self.err_first = 0
        self.slot = 0
        self.leaves = 0
        rows = [("sha256", "chain", False, "own"), ("sha256", "chain", False, "other"),
                ("sha512", "chain", False, None), ("sha512", "chain", True, None),
                ("shake256", "chain", False, "keccak"), ("shake256", "chain", True, None),
                ("sha3_256", "tree", False, None), ("sha256", "tree", True, "own")]
        for alg, kind, dbl, where in rows:
            await self.row(alg, kind, dbl, where)
        self.mon.stop()

    def target(self, alg, kind, slot):
        rng = self.rng
        if kind == "chain":
            template, cp, out_len = random_chain(rng, alg, steps=rng.randint(3, 8))
            return chain_item(self.q, alg, slot, template, cp, out_len, rng=rng)
        node_len = min(32, tlm.DIGEST_BYTES[alg])
        leaves = rng.randint(5, 12)
        self.leaves = leaves
        template, tp = random_tree(rng, alg, leaves, node_len)
        return tree_item(self.env, self.q, alg, slot, template,
                         rng.randbytes(leaves * node_len), tp, rng=rng)

    async def row(self, alg, kind, dbl, where):
        env = self.env
        rng = self.rng
        name = f"{alg} {kind} {'double' if dbl else 'single'}" + (f" ({where})" if where else "")
        sha256 = alg in ("sha224", "sha256")
        await self.wait_done()
        slot = self.slot % self.cfg.num_contexts
        self.slot += 1
        mid = midstate_item(self.q, alg, slot, rng.randbytes(tlm.BLOCK_BYTES[alg]))
        await env.driver.submit(mid)
        await self.wait_done()
        core, fillers = await hold_other_cores(self, rng, self.fill_q)
        if core is None:
            return
        word = rng.randrange(8, 25) if where == "keccak" else rng.randrange(8)
        half = 1 if where == "other" else 0
        bit_b = rng.randrange(64) if not sha256 else rng.randrange(32) + 32 * half
        await self.inject(tlm.RAM_MIDSTATE, word, bit_b, dbl=dbl, core=core)
        target = self.target(alg, kind, slot)
        r0, _ = self.mon.totals()
        await env.driver.submit(target)
        two_groups = dbl and not sha256
        if two_groups:
            tlm.expect_poisoned(target.expect, tlm.ST_STATE_PARITY, mid_detail(0b11, word))
        fired = await self.wait_fired(name)
        await self.wait_done()
        await self.settle_writes()
        runs = self.lanemon.runs.get(target.tag) or []
        if not runs:
            env.sb.error(f"{name}: the target never ran")
            return
        ran_core, ran_lane = runs[-1]["core"], runs[-1]["lane"]
        if ran_core != core:
            env.sb.error(f"{name}: the target ran on core {ran_core}, the injection was armed "
                         f"into core {core}")
        # the lane's own half: lane l of a SHA-224/256 midstate owns half l
        hit = fired and (not sha256 or dbl or (bit_b >> 5) == ran_lane)
        # A SHA-224/256 tree of TREE_PAIR_LEAVES leaves or more runs on both lanes of its core
        # (tree sequencer page, Pairing): each lane restores the midstate into its own half at
        # its first pass, lane 0 first, so the flip lands in lane 0's half.
        lanes = 2 if (kind == "tree" and sha256 and self.leaves >= TREE_PAIR_LEAVES) else 1
        if hit and two_groups:
            self.ras.count(tlm.RAM_MIDSTATE, uncorr=1)
            want_restores = 1
        elif hit:
            self.ras.count(tlm.RAM_MIDSTATE, corr=1)
            want_restores = lanes + 1
        else:
            want_restores = lanes
        r1, _ = self.mon.totals()
        got = r1 - r0
        self.record_perf(f"midstate {name}: core {ran_core} lane {ran_lane} word {word} bit "
                         f"{bit_b}: status {tlm.STATUS_NAME.get(target.expect.status)}, "
                         f"restores {got} (want {want_restores}) INFO")
        retried = sum(1 for s in self.lanemon.status_by_tag.get(target.tag, []) if s == ST_RETRY)
        if retried:
            env.sb.error(f"{name}: the target ended ST_RETRY {retried} times; a midstate error "
                         f"is served by a reload of the step (or ends the job), never a retry")
        if got != want_restores:
            env.sb.error(f"{name}: {got} context-store restores by the target, "
                         f"{want_restores} expected")
        await self.check_counters(name)
        first = self.err_first
        self.err_first = await self.drain_log(name, self.err_first)
        await self.check_err_irq(name, expect_set=self.err_first > first)
        for it in fillers:
            if not self.done(it):
                env.sb.error(f"{name}: filler {it} did not complete")
