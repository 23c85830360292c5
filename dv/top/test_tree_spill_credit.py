"""test_tree_spill_credit: trees spilling on every core with the spill BRESPs held back (write
DMA page, Spill credit; dispatcher page, Spill credit).

EREG_TREE_LIMIT 2 on every core and slow write responses (BRESP 250 to 350 cycles after the
last W beat), and the memory holds the BRESPs of spill writes (ID class 2) back until five of
one core are due or the oldest has waited SPILL_B_HOLD cycles more (HceAxiMem.set_b_hold), so
that a core's spill bursts pile up unanswered: SHA-256 trees of 150 to 200 leaves on four
queues, so up to four cores spill at once (Secure-boot: a 120-leaf SHA-256 and a 40-leaf
SHA-512 tree on its one core), beside SHAKE256 HASH jobs with outputs of 1 to 4 KiB (data
bursts) on the other queues. Checks: every root, node and HASH output (model, hashlib); in
every aclk cycle, from read-only probes of the write DMA (hce_top_public.vlt), that a spill
burst at the write DMA's closed-burst head that neither issues nor parks waits only for the W
FIFO to reach its first beat or for a filling park, never for its own core's room behind its
own parked burst; that spill bursts reached that head and every core's spill bursts went out
on the bus, and that every probe read was a number (else the check did not run).

INFO, no check: per core the most spill bursts seen on the bus at once without their BRESP
taken (AW accepted, B not yet taken; the output arbiter's count is at least that), the aclk
cycles with a spill burst at the closed-burst head and those in which it waited, and the eclk
cycles in which the output arbiter held a core's spill credit (five bursts owed). With one tree
per core the credit is not reached here: a core spills only while no parent is pending and a
fill waits for its own burst's BRESP (tree sequencer page, Spill and fill); the credit is
checked at unit level (test_wdma_spill_two_cores)."""

import random

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_cts_items import midstate_item, random_tree, require_cts, tree_item
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs

CSR_LIMIT = 2
CORE_ID_W = 2
IDC_SPILL = 2          # AWID class of spill writes ({IDC_SPILL, core}, write DMA page)
ID_CLASS_SHIFT = 4     # AWID[5:4] is the class
SPILL_B_HOLD = 1500    # aclk cycles a held spill BRESP may wait past its latency
SPILL_CREDITS = 5      # spill bursts of one core owed a BRESP that hold its next header


class SpillHeadProbe:
    """aclk: waits of a spill burst at the write DMA's closed-burst head; eclk: cycles in which
    the output arbiter holds a core's spill credit."""

    def __init__(self, dut):
        self.dut = dut
        self.own_waits = 0
        self.other_waits = 0
        self.spill_heads = 0
        self.unreadable = 0
        self.bad = []
        self.held = 0
        self.running = True
        cocotb.start_soon(self._bus())
        cocotb.start_soon(self._eng())

    async def _bus(self):
        w = self.dut.u_bus_top.u_dma.u_wdma
        cycle = 0
        while self.running:
            await RisingEdge(self.dut.aclk)
            await ReadOnly()
            cycle += 1
            try:
                if not int(w.bq_valid.value):
                    continue
                bq = int(w.bq.value)
                if not (bq >> CORE_ID_W) & 1:
                    continue
                core = bq & ((1 << CORE_ID_W) - 1)
                self.spill_heads += 1
                room = (int(w.spill_room.value) >> core) & 1
                own_park = (int(w.park_valid_q.value) >> core) & 1
                if int(w.bq_ready.value) or int(w.aw_valid_o.value) or (room and not own_park):
                    continue
                if own_park:
                    self.own_waits += 1
                    if len(self.bad) < 10:
                        self.bad.append((cycle, core))
                elif int(w.wlen_valid.value) or int(w.park_filling_q.value):
                    self.other_waits += 1
                else:
                    self.own_waits += 1
                    if len(self.bad) < 10:
                        self.bad.append((cycle, core))
            except ValueError:
                self.unreadable += 1

    async def _eng(self):
        a = self.dut.u_eng_top.u_out_arb
        while self.running:
            await RisingEdge(self.dut.eclk)
            try:
                if int(a.spill_full.value):
                    self.held += 1
            except ValueError:
                self.unreadable += 1


@pyuvm.test()
class test_tree_spill_credit(HceBaseTest):
    SEED = 8811
    MAX_CYCLES = 3_000_000
    STALL_CYCLES = 400_000

    async def body(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_TREE)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(250, 350))
        mem.set_backpressure(0.05, 0.05, 0.05, 0.05, 0.05)
        mem.start_b_tracking()
        mem.set_b_hold(lambda awid: awid >> ID_CLASS_SHIFT == IDC_SPILL, count=SPILL_CREDITS,
                       max_cycles=SPILL_B_HOLD)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5)
        ncores = self.cfg.num_cores
        await env.csr.write(tlm.EREG_TREE_LIMIT, sum(CSR_LIMIT << (8 * c) for c in range(ncores)))
        env.model.tree_limits = [CSR_LIMIT] * ncores
        tree_qs = sorted({q % nq for q in range(min(4, ncores))} | {0, 1 % nq})
        bulk_qs = [q for q in range(nq) if q not in tree_qs] or [0]
        items = {q: [] for q in range(nq)}
        plan = [("sha256", 200, 32), ("sha256", 150, 32), ("sha256", 180, 32),
                ("sha256", 170, 32)][:len(tree_qs)]
        if self.small:
            plan = [("sha256", 120, 32), ("sha512", 40, 64)]
        for k, (alg, n, nl) in enumerate(plan):
            q = tree_qs[k % len(tree_qs)]
            slot = q
            items[q].append(midstate_item(q, alg, slot, rng.randbytes(tlm.BLOCK_BYTES[alg]),
                                          rng))
            template, tp = random_tree(rng, alg, n, nl)
            s_max, _ = tlm.tree_spill_plan(n, CSR_LIMIT)
            tp.scratch_addr = env.mem_agent.alloc(tlm.SPILL_ENTRY_BYTES * s_max, align=64)
            items[q].append(tree_item(env, q, alg, slot, template, rng.randbytes(n * nl), tp,
                                      rng=rng))
        for k in range(8 if not self.small else 3):
            it = make_item(rng, bulk_qs[k % len(bulk_qs)], "shake256", rng.randrange(0, 600))
            it.out_len = rng.randint(1024, 4096)
            items[it.queue].append(it)
        probe = SpillHeadProbe(env.dut)
        await self.run_seqs([HceSeqJobs(f"spill_credit_q{q}", items=lst, rng=rng,
                                        max_gap_ns=100) for q, lst in items.items() if lst])
        await self.wait_done()
        probe.running = False
        owed = {aid & ((1 << CORE_ID_W) - 1): n for aid, n in mem.max_open_by_id.items()
                if aid >> ID_CLASS_SHIFT == IDC_SPILL}
        owed_txt = " ".join(f"core{c}={owed[c]}" for c in sorted(owed)) or "none"
        self.record_perf(f"spill_credit held_eclk={probe.held} spill_head_aclk="
                         f"{probe.spill_heads} head_waits_w_fifo_or_fill="
                         f"{probe.other_waits} head_waits_own_core={probe.own_waits} "
                         f"max_spill_owed_on_bus {owed_txt} INFO")
        if probe.own_waits:
            sb.error(f"a spill burst waited {probe.own_waits} aclk cycles at the write DMA's "
                     f"closed-burst head for its own core's room (first {probe.bad})")
        if not probe.spill_heads or sorted(owed) != list(range(ncores)):
            sb.error(f"the layout missed its aim: {probe.spill_heads} aclk cycles with a spill "
                     f"burst at the write DMA's closed-burst head, spill bursts on the bus of "
                     f"cores {sorted(owed)} (every core expected)")
        if probe.unreadable:
            sb.error(f"{probe.unreadable} probe reads of the write DMA or the output arbiter "
                     f"were not a number: the per-cycle check did not run there")
