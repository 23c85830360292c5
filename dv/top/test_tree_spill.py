"""test_tree_spill: node-stack spill of TREE jobs (unit interfaces, "Chain, tree, key and MAC
channels": Descriptor rules / TREE, Spill bus path).

1. EREG_TREE_LIMIT of every core at 3: trees of 33 to 255 leaves with stack_limit 0 (limit 3),
   1 (at least 2), 2 and 5 (the smaller CSR limit wins), SHA-256, SHA-512 and SHAKE256, on
   every queue at once. Then EREG_TREE_LIMIT 0 and stack_limit 2 and 4 alone. Each job must
   spill at least the bottom depths the limit forces (one 64-byte write with ID class 2 at
   scratch_addr + 64 d per spill, inside the job's scratch range only), and every read of a
   scratch entry must come after the write of that entry and after its BRESP (the spill-read
   ordering of the read DMA); the root is checked against the model and every node against
   hashlib. The register reads back what was written.
2. SLVERR on the spill write of the bottom entry of a tree on a HALT-policy queue: WRITE_BUS,
   one error-log record, the queue halts (a job behind it waits in the SQ) and restarts.
3. SLVERR on the spill read of the bottom entry on a CONTINUE queue: DATA_BUS, no output, the
   next job of the queue completes; meanwhile the other queues run trees that must finish.
Secure-boot: the same on its two queues with fewer trees."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import check_error_log
from hce_cts_items import midstate_item, random_tree, require_cts, tree_item
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles

CSR_LIMIT = 3


@pyuvm.test()
class test_tree_spill(HceBaseTest):
    SEED = 5501
    MAX_CYCLES = 1_500_000
    STALL_CYCLES = 100_000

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
        self.hq = 0
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, halt_policy=(q == self.hq),
                                         irq_mode=(q % 2 == 0))
        self.spill_writes = []   # (addr, cycle)
        self.spill_reads = []    # (addr, cycle)
        self.written = set()
        mem.write_callbacks.append(self._on_write)
        mem.read_callbacks.append(self._on_read)
        self.slots = {}
        self.jobs = []

        # ---- 1. limits from the CSR and the descriptor ----------------------------------------
        ncores = self.cfg.num_cores
        word = sum(CSR_LIMIT << (8 * c) for c in range(ncores))
        await env.csr.write(tlm.EREG_TREE_LIMIT, word)
        got = await env.csr.read(tlm.EREG_TREE_LIMIT)
        if got != word:
            sb.error(f"EREG_TREE_LIMIT reads 0x{got:08x} after writing 0x{word:08x}")
        env.model.tree_limits = [CSR_LIMIT] * ncores
        plan = [("sha256", 64, 32, 0), ("sha512", 100, 64, 2), ("shake256", 255, 32, 5),
                ("sha256", 33, 16, 1), ("sha512", 37, 24, 0), ("shake256", 48, 64, 0)]
        if self.small:
            plan = plan[:4]
        items = {q: [] for q in range(nq)}
        for k, (alg, n, nl, lim) in enumerate(plan):
            q = 1 + k % (nq - 1) if nq > 1 else 0
            items[q] += self._tree(q, alg, n, nl, lim)
        await self.run_seqs([HceSeqJobs(f"spill_q{q}", items=lst, rng=rng, max_gap_ns=100)
                             for q, lst in items.items() if lst])
        await self.wait_done()
        await env.csr.write(tlm.EREG_TREE_LIMIT, 0)
        env.model.tree_limits = [0] * ncores
        second = self._tree(1 % nq, "sha256", 70, 32, 2) + self._tree(1 % nq, "sha512", 40, 48, 4)
        await self.run_seqs([HceSeqJobs("spill_desc", items=second, rng=rng)])
        await self.wait_done()
        self._check_spills()

        # ---- 2. SLVERR on a spill write: WRITE_BUS on a HALT queue ---------------------------
        bg = self._background(rng)
        bg_task = cocotb.start_soon(self.run_seqs(bg))
        bad = self._tree(self.hq, "sha256", 64, 32, 2, err=("write", 2))
        await self.run_seqs([HceSeqJobs("bad_write", items=bad, rng=rng)])
        await wait_completed(env, bad[-1])
        if bad[-1].expect.status != tlm.ST_WRITE_BUS:
            sb.error(f"spill write error predicted {tlm.STATUS_NAME.get(bad[-1].expect.status)}")
        await self._check_halt_and_restart(self.hq, rng)

        # ---- 3. SLVERR on a spill read: DATA_BUS on a CONTINUE queue -------------------------
        cq = 1 % nq
        bad_rd = self._tree(cq, "shake256", 40, 32, 2, err=("read", 2))
        after = self._tree(cq, "sha256", 9, 32, 0)
        await self.run_seqs([HceSeqJobs("bad_read", items=bad_rd + after, rng=rng)])
        await self.wait_done()
        await bg_task
        if bad_rd[-1].expect.status != tlm.ST_DATA_BUS:
            sb.error(f"spill read error predicted {tlm.STATUS_NAME.get(bad_rd[-1].expect.status)}")
        want = sorted([tlm.ST_WRITE_BUS, tlm.ST_DATA_BUS])
        got_st = sorted(c.status for _, c in sb.error_completions)
        if got_st != want:
            sb.error(f"error completions {[tlm.STATUS_NAME.get(s) for s in got_st]}, WRITE_BUS "
                     f"and DATA_BUS expected")
        await check_error_log(env, list(sb.error_completions), "spill errors")
        ok = sum(1 for it in self.jobs if it.expect is not None and it.expect.hash_steps)
        self.logger.info("%d TREE jobs (%d OK with spill), %d spill writes, %d spill reads",
                         len(self.jobs), ok, len(self.spill_writes), len(self.spill_reads))

    # -- items ------------------------------------------------------------------------------------
    def _tree(self, q, alg, n, nl, stack_limit, err=None):
        """A midstate part (when the queue has none of this algorithm) and a TREE job with its
        own scratch buffer; err = ("write" | "read", resp) on the bottom entry."""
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
            blocks = rng.randint(0, 2)
            out.append(midstate_item(q, alg, slot, rng.randbytes(blocks *
                                                                 tlm.BLOCK_BYTES[alg]), rng))
        template, tp = random_tree(rng, alg, n, nl)
        tp.stack_limit = stack_limit
        s_max, _ = tlm.tree_spill_plan(n, 2)
        tp.scratch_addr = env.mem_agent.alloc(tlm.SPILL_ENTRY_BYTES * s_max, align=64)
        it = tree_item(env, q, alg, self.slots[key], template, rng.randbytes(n * nl), tp,
                       out_len_zero=rng.random() < 0.5, rng=rng)
        if err is not None:
            kind, resp = err
            r = tlm.HceErrRange(tp.scratch_addr, tp.scratch_addr + tlm.SPILL_ENTRY_BYTES, resp,
                                on_read=(kind == "read"), on_write=(kind == "write"))
            env.model.add_err_range(r)
            it.cts_err_range = r
        out.append(it)
        self.jobs.append(it)
        return out

    def _background(self, rng):
        """Trees on the queues other than the two error queues, to finish beside them."""
        nq = self.cfg.num_queues
        seqs = []
        for q in range(2, nq):
            lst = self._tree(q, rng.choice(("sha256", "sha512")), rng.choice((5, 17, 40)), 32,
                             rng.choice((0, 2)))
            seqs.append(HceSeqJobs(f"bg_q{q}", items=lst, rng=rng))
        return seqs

    # -- observation ------------------------------------------------------------------------------
    def _scratch_of(self, a):
        for it in self.jobs:
            exp = it.expect
            if exp is not None and exp.scratch[0] <= a < exp.scratch[1]:
                return it
        return None

    def _on_write(self, awid, writes, resp, cycle):
        if (awid >> 4) != 2 or not writes:
            return
        lo = min(a for a, _ in writes)
        self.spill_writes.append((lo, cycle))
        if not resp:
            self.written.add(lo)

    def _on_read(self, rid, addr, beats, cycle):
        it = self._scratch_of(addr)
        if it is None:
            return
        self.spill_reads.append((addr, cycle))
        entry = addr - addr % tlm.SPILL_ENTRY_BYTES
        if entry not in self.written and getattr(it, "cts_err_range", None) is None:
            self.env.sb.error(f"{it}: spill read at 0x{addr:x} of an entry never written")
        for lo, hi, _bid in self.env.mem_agent.mem.pending_b:
            if lo < addr + beats * self.cfg.beat_bytes and addr < hi:
                self.env.sb.error(f"{it}: spill read at 0x{addr:x} issued before the BRESP of "
                                  f"the spill write at 0x{lo:x}")

    def _check_spills(self):
        sb = self.env.sb
        for it in self.jobs:
            exp = it.expect
            if exp is None or exp.status != tlm.ST_OK:
                continue
            lo = exp.scratch[0]
            depths = {(a - lo) // tlm.SPILL_ENTRY_BYTES for a, _ in self.spill_writes
                      if exp.scratch[0] <= a < exp.scratch[1]}
            missing = [d for d in range(exp.spill_must) if d not in depths]
            if missing:
                sb.error(f"{it}: limit {it.cts_params.stack_limit} (CSR {CSR_LIMIT} or 0): "
                         f"stack depths {missing} never spilled ({exp.spill_must} must be)")
            reads = [a for a, _ in self.spill_reads if exp.scratch[0] <= a < exp.scratch[1]]
            if exp.spill_must and not reads:
                sb.error(f"{it}: spilled entries never read back")

    async def _check_halt_and_restart(self, q, rng):
        env = self.env
        sb = env.sb
        st = await env.csr.qread(q, tlm.QREG_STATUS)
        if not st & 1:
            sb.error(f"q{q} (HALT policy) not halted after WRITE_BUS (STATUS 0x{st:08x})")
        behind = self._tree(q, "sha256", 3, 32, 0)
        await self.run_seqs([HceSeqJobs("behind_halt", items=behind, rng=rng)])
        await aclk_cycles(env.dut.aclk, 3000)
        first = behind[0]
        if first.expect is not None and (q, first.sq_idx) not in sb.live:
            sb.error(f"q{q}: a descriptor submitted after the WRITE_BUS halt completed before "
                     f"the restart")
        head = await env.csr.qread(q, tlm.QREG_SQ_HEAD)
        if head != first.sq_idx:
            sb.error(f"q{q} halted: SQ_HEAD {head}, the held descriptor is at {first.sq_idx}")
        await env.driver.restart_queue(q)
        for it in behind:
            await wait_completed(env, it)
