"""test_tree_pair_lane_ecc: a flipped node-stack word read by each lane's message builder of a
paired tree, at the top level (REG_INJECT with RAM_NODE_STACK and the core field; cts_tree page,
"Node stack RAM and RAS", "Message builders", "Lane join").

Paired SHA-256 trees of 300 leaves (Secure-boot 120) run on a CONTINUE queue while HASH jobs of
every size class run on another queue (on Datacenter-RoT on the other cores, beside the tree).
In the middle of each tree a two-bit flip is armed on the tree's core after a random delay; it
flips the next word written into that node stack. A passive probe of the stack (read-only
probes of hce_top_public.vlt) records the word address of that write and, for the first
uncorrectable read of that word, the port and the lane of the message builder that read it.
For each tree:
* the tree ends ST_STACK_ECC, its detail is exactly the flipped word's address, and its
  error-log record carries it (RAM_NODE_STACK);
* the uncorrectable read is a message-builder read of that address (or a spill or root read,
  recorded as such), and no other word reads uncorrectable;
* the tree's STATUS comes from lane 0 (the owner) whichever lane's builder found the word, and
  both lanes are free afterwards (the next tree on the queue is placed and completes);
* every HASH job completes OK with the right digest (scoreboard).
Trees are run until each lane's builder has been the reader at least once (at most ATTEMPTS
trees); a lane that never is fails the test. A paired tree is one job on both lanes, so the
STACK_ECC of either lane's read ends that job and no other."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_ctx_check import check_error_log
from hce_cts_items import completed_status, midstate_item, random_tree, require_cts, tree_item
from hce_lane_base_test import HceLaneBaseTest
from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles

ATTEMPTS = 12


class StackProbe:
    """Per core: the word address of every injected stack write, and every uncorrectable
    stack read (address, port 'm<lane>' for a message-builder read, else 'o')."""

    def __init__(self, dut, ncores):
        self.dut = dut
        self.ncores = ncores
        self.flips = {c: [] for c in range(ncores)}
        self.bad_reads = {c: [] for c in range(ncores)}
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    async def _run(self):
        et = self.dut.u_eng_top
        h = []
        for c in range(self.ncores):
            tr = et.gen_cluster[c].u_cluster.u_cts.gen_tree1.u_cts_tree  # TREE_JOBS = 1
            h.append((tr.u_stack, tr))
        cycle = 0
        while self.running:
            await RisingEdge(self.dut.eclk)
            cycle += 1
            for c, (st, tr) in enumerate(h):
                try:
                    if int(st.inj_fired_o.value):
                        self.flips[c].append((cycle, int(st.ram_wr_addr.value)))
                    if int(st.rd_uncorr_o.value):
                        port = (f"m{int(tr.m_lane_s2_q.value)}" if int(st.m_rd_valid_o.value)
                                else "o")
                        self.bad_reads[c].append((cycle, int(st.rd_addr_o.value), port))
                except ValueError:
                    continue


@pyuvm.test()
class test_tree_pair_lane_ecc(HceLaneBaseTest):
    SEED = 9931
    MAX_CYCLES = 4_000_000
    STALL_CYCLES = 100_000

    async def main(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_TREE)
        self.rng = rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        self.tq, self.oq = 0, 1 % nq
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, halt_policy=False)
        mid = midstate_item(self.tq, "sha256", 0, rng.randbytes(64), rng)
        await self.run_seqs([HceSeqJobs("mid", items=[mid], rng=rng)])
        await wait_completed(env, mid)
        probe = StackProbe(env.dut, self.cfg.num_cores)
        probe.start()
        leaves = 120 if self.small else 300
        readers = {}
        errs = []
        for attempt in range(ATTEMPTS):
            if "m0" in readers.values() and "m1" in readers.values():
                break
            tree = self._tree(leaves)
            others = [make_item(rng, self.oq, rng.choice(("sha256", "sha3_256", "sha512")),
                                rng.randrange(0, 4096)) for _ in range(6)]
            await self.run_seqs([HceSeqJobs(f"others{attempt}", items=others, rng=rng)])
            await self.run_seqs([HceSeqJobs(f"tree{attempt}", items=[tree], rng=rng)])
            while tree.expect is None:
                await aclk_cycles(env.dut.aclk, 1)
            tlm.allow_status(tree.expect, tlm.ST_STACK_ECC)
            where = None
            for _ in range(20000):
                where = self.lanemon.where(tree.tag)
                if where is not None:
                    break
                await aclk_cycles(env.dut.aclk, 4)
            if where is None:
                sb.error(f"{tree}: never seen running in the lane monitor")
                break
            core = where[0]
            n_flips = len(probe.flips[core])
            n_bad = len(probe.bad_reads[core])
            await aclk_cycles(env.dut.aclk, rng.randrange(200, 2500))
            await self.inject(tlm.RAM_NODE_STACK, 7, 33, dbl=True, core=core)
            fired = await self.wait_fired(f"{tree} (attempt {attempt})")
            await wait_completed(env, tree)
            for it in others:
                await wait_completed(env, it)
            bad_others = [it for it in others if completed_status(env, it) != tlm.ST_OK]
            if bad_others:
                sb.error(f"attempt {attempt}: {len(bad_others)} HASH jobs beside the tree did "
                         f"not complete OK")
            if not fired:
                break
            flips = probe.flips[core][n_flips:]
            bad = probe.bad_reads[core][n_bad:]
            cpl = self._cpl(tree)
            if len(flips) != 1:
                sb.error(f"attempt {attempt}: {len(flips)} injected stack writes on core {core}")
                continue
            addr = flips[0][1]
            if cpl is None or cpl.status != tlm.ST_STACK_ECC:
                sb.error(f"attempt {attempt}: {tree} ended "
                         f"{tlm.STATUS_NAME.get(completed_status(env, tree))} after a flip of "
                         f"word 0x{addr:04x}, STACK_ECC expected")
                continue
            errs.append((tree.expect, cpl))
            if cpl.detail != addr:
                sb.error(f"attempt {attempt}: STACK_ECC detail 0x{cpl.detail:04x}, the flipped "
                         f"word is 0x{addr:04x}")
            if not bad or any(a != addr for _, a, _ in bad):
                sb.error(f"attempt {attempt}: uncorrectable reads {bad}, only word 0x{addr:04x} "
                         f"expected")
                continue
            readers[attempt] = bad[0][2]
            self.record_perf(f"attempt{attempt}_flip word=0x{addr:04x} read_by={bad[0][2]} "
                             f"core={core} INFO")
            # Both lanes are free: the next paired tree on the queue is placed and completes.
            after = self._tree(40)
            await self.run_seqs([HceSeqJobs(f"after{attempt}", items=[after], rng=rng)])
            await wait_completed(env, after)
            if completed_status(env, after) != tlm.ST_OK:
                sb.error(f"attempt {attempt}: {after} after the STACK_ECC did not complete OK")
        probe.stop()
        for lane in (0, 1):
            if f"m{lane}" not in readers.values():
                sb.error(f"lane {lane}'s message builder never read the flipped word in "
                         f"{len(readers)} trees whose flip was read ({sorted(readers.items())})")
        await self.wait_done()
        got = [c.status for _, c in sb.error_completions]
        if got != [tlm.ST_STACK_ECC] * len(errs):
            sb.error(f"error completions {[tlm.STATUS_NAME.get(s) for s in got]}, "
                     f"{len(errs)} STACK_ECC expected")
        await check_error_log(env, list(sb.error_completions), "paired-tree lane STACK_ECC")

    def _tree(self, n):
        rng = self.rng
        template, tp = random_tree(rng, "sha256", n, 32)
        return tree_item(self.env, self.tq, "sha256", 0, template, rng.randbytes(n * 32), tp,
                         rng=rng)

    def _cpl(self, it):
        for e, c in self.env.sb.error_completions:
            if e is it.expect:
                return c
        return None
