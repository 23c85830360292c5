"""test_tree_pair_spill: node-stack spill of paired trees at a small limit (cts_tree page,
"Stack evaluation", "Pairing", "Spill and fill").

EREG_TREE_LIMIT 2 on every core, then stack_limit 3 with the register at 0: SHA-256 trees of
9 to 800 leaves (both lanes of their core; Secure-boot: up to 300) and a SHA-512 tree (one
lane) beside them, on every queue. Checks beyond the root and every node (model, hashlib):

* the bytes of every spill entry: one 64-byte write (ID class 2) at scratch_addr + 64 d inside
  the job's scratch range (64 bytes per entry of the one-lane stack, which pairing keeps), the
  first node_len bytes a leaf or a node value of that job, the rest zero;
* the number of spill bursts: at least the depths the limit forces, and exactly one read of
  each written entry before the same depth is written again, so the bursts equal the reads;
* every read of an entry after the write of that entry and after its BRESP."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_cts_items import midstate_item, random_tree, require_cts, tree_item
from hce_seq_jobs import HceSeqJobs

CSR_LIMIT = 2


@pyuvm.test()
class test_tree_pair_spill(HceBaseTest):
    SEED = 8808
    MAX_CYCLES = 2_000_000
    # A tree of several hundred leaves at limit 2 runs for over 150,000 aclk cycles without a
    # completion (spill and fill round trips through memory on almost every node).
    STALL_CYCLES = 400_000

    async def body(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        self.rng = rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=(q % 2 == 0))
        self.events = []   # (kind, addr, data or None, cycle)
        self.written = set()
        mem.write_callbacks.append(self._on_write)
        mem.read_callbacks.append(self._on_read)
        self.slots = {}
        self.jobs = []   # (item, leaves)
        ncores = self.cfg.num_cores

        # ---- 1. EREG_TREE_LIMIT 2 ------------------------------------------------------------
        await env.csr.write(tlm.EREG_TREE_LIMIT, sum(CSR_LIMIT << (8 * c) for c in range(ncores)))
        env.model.tree_limits = [CSR_LIMIT] * ncores
        plan = [("sha256", 9, 32), ("sha256", 100, 16), ("sha256", 300, 32),
                ("sha512", 40, 64), ("sha256", rng.randint(400, 800), 32),
                ("sha256", 57, 24)]
        if self.small:
            plan = [("sha256", 9, 32), ("sha256", 100, 16), ("sha256", 300, 32),
                    ("sha512", 20, 64)]
        items = {q: [] for q in range(nq)}
        for k, (alg, n, nl) in enumerate(plan):
            q = k % nq
            items[q] += self._tree(q, alg, n, nl, 0)
        await self.run_seqs([HceSeqJobs(f"pspill_q{q}", items=lst, rng=rng, max_gap_ns=100)
                             for q, lst in items.items() if lst])
        await self.wait_done()

        # ---- 2. stack_limit 3, register 0 ----------------------------------------------------
        await env.csr.write(tlm.EREG_TREE_LIMIT, 0)
        env.model.tree_limits = [0] * ncores
        second = self._tree(0, "sha256", 200, 32, 3) + self._tree(0, "sha224", 77, 28, 3)
        await self.run_seqs([HceSeqJobs("pspill_desc", items=second, rng=rng)])
        await self.wait_done()
        self._check()

    def _tree(self, q, alg, n, nl, stack_limit):
        env = self.env
        rng = self.rng
        out = []
        key = (q, alg)
        if key not in self.slots:
            per_q = max(1, self.cfg.num_contexts // self.cfg.num_queues)
            used = [s for (qq, _a), s in self.slots.items() if qq == q]
            slot = q * per_q + len(used) % per_q
            for k2, s in list(self.slots.items()):
                if s == slot:
                    del self.slots[k2]
            self.slots[key] = slot
            out.append(midstate_item(q, alg, slot,
                                     rng.randbytes(rng.randint(0, 1) * tlm.BLOCK_BYTES[alg]),
                                     rng))
        template, tp = random_tree(rng, alg, n, nl)
        tp.stack_limit = stack_limit
        s_max, _ = tlm.tree_spill_plan(n, 2)
        tp.scratch_addr = env.mem_agent.alloc(tlm.SPILL_ENTRY_BYTES * s_max, align=64)
        leaves = rng.randbytes(n * nl)
        it = tree_item(env, q, alg, self.slots[key], template, leaves, tp, rng=rng)
        out.append(it)
        self.jobs.append((it, leaves))
        return out

    def _on_write(self, awid, writes, resp, cycle):
        if (awid >> 4) != 2 or not writes:
            return
        lo = min(a for a, _ in writes)
        buf = bytearray(tlm.SPILL_ENTRY_BYTES)
        for a, d in writes:
            if lo <= a < lo + len(buf):
                buf[a - lo:a - lo + len(d)] = d[:len(buf) - (a - lo)]
        self.events.append(("w", lo, bytes(buf), cycle))
        if not resp:
            self.written.add(lo)

    def _scratch_job(self, a):
        for it, _l in self.jobs:
            exp = it.expect
            if exp is not None and exp.scratch[0] <= a < exp.scratch[1]:
                return it
        return None

    def _on_read(self, rid, addr, beats, cycle):
        if self._scratch_job(addr) is None:
            return
        self.events.append(("r", addr, None, cycle))
        for lo, hi, _bid in self.env.mem_agent.mem.pending_b:
            if lo < addr + beats * self.cfg.beat_bytes and addr < hi:
                self.env.sb.error(f"spill read at 0x{addr:x} issued before the BRESP of the "
                                  f"spill write at 0x{lo:x}")

    def _check(self):
        sb = self.env.sb
        total_w = total_r = 0
        for it, leaves in self.jobs:
            exp = it.expect
            if exp is None or exp.status != tlm.ST_OK:
                sb.error(f"{it}: not predicted OK")
                continue
            lo, hi = exp.scratch
            nl = it.cts_params.node_len
            values = {leaves[j:j + nl] for j in range(0, len(leaves), nl)}
            values |= {v[:nl] for _m, _n, v in exp.hash_steps}
            mine = [e for e in self.events if lo <= e[1] < hi]
            state = {}
            writes = reads = 0
            for kind, a, data, _cy in mine:
                entry = a - (a - lo) % tlm.SPILL_ENTRY_BYTES
                if kind == "w":
                    writes += 1
                    if a != entry:
                        sb.error(f"{it}: spill write at 0x{a:x} not at an entry")
                    if state.get(entry) == "w":
                        sb.error(f"{it}: entry 0x{entry:x} written twice without a read")
                    state[entry] = "w"
                    if data[:nl] not in values:
                        sb.error(f"{it}: spill entry 0x{entry:x} holds {data[:nl].hex()}, no "
                                 f"leaf or node of the job")
                    if any(data[nl:]):
                        sb.error(f"{it}: spill entry 0x{entry:x}: bytes past node_len not zero")
                else:
                    reads += 1
                    if state.get(entry) != "w":
                        sb.error(f"{it}: read of entry 0x{entry:x} that holds no spilled node")
                    state[entry] = "r"
            left = [hex(e) for e, s in state.items() if s == "w"]
            if left:
                sb.error(f"{it}: spilled entries never read back: {left}")
            if writes != reads:
                sb.error(f"{it}: {writes} spill bursts, {reads} spill reads")
            if writes < exp.spill_must:
                sb.error(f"{it}: {writes} spill bursts, at least {exp.spill_must} must be")
            self.logger.info("%s: %d leaves, %d spill bursts, %d spill reads", it,
                             it.cts_params.leaf_count, writes, reads)
            total_w += writes
            total_r += reads
        stray = [e for e in self.events if e[0] == "w" and self._scratch_job(e[1]) is None]
        if stray:
            sb.error(f"spill write at 0x{stray[0][1]:x} outside every job's scratch buffer")
        if not total_w:
            sb.error("no spill burst at all: the limit did not act")
        self.logger.info("%d TREE jobs, %d spill bursts, %d spill reads", len(self.jobs),
                         total_w, total_r)
