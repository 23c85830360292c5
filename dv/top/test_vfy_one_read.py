"""test_vfy_one_read: one read stream for both runs of a verified job (datacenter_rot_verify;
doc/units/verify.rst, One read stream: "The copy issues no AXI read", "the two runs see the
same bytes even if memory changes during the job: the bytes are read from memory once").

Verified jobs (queues 0 and 1, VERIFY policy) and unverified jobs (queues 2 and 3) of 1 to 4 KiB
SHA-256, SHA-512, SHA3-256 and SHAKE256 with random memory latency (5 to 200 aclk per burst),
response reordering and back-pressure. For each job the test sums, over every data read burst
the engine issues (ID class 0), the bytes of the burst that fall inside the job's source
buffer: each source byte is read once, for verified and unverified jobs alike.
Memory change during the job: on every job, once the R beats of the first burst that reads a
given part of its source have all been returned, that part of the source is overwritten in
memory with other bytes. The bytes were read once, before the change, so both runs hash the
original message: every job ends ST_OK with the model's digest of the original message
(predicted at submission), and no verified job ends ST_FAULT.
Until the read DMA's LEAD/FOLLOW pairing is built the copy reads the source a second time:
its bytes count twice, and a copy whose read is answered after the change hashes other bytes
(a false ST_FAULT, which fails the test as a wrong status)."""

import random

import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge

from hce_seq_bulk import make_item
from hce_seq_jobs import HceSeqJobs
from hce_vfy_base_test import HceVfyBaseTest


@pyuvm.test()
class test_vfy_one_read(HceVfyBaseTest):
    SEED = 7676
    MAX_CYCLES = 800_000

    def _on_read(self, rid, addr, beats, cycle):
        if rid >> 4:
            return
        nbytes = beats * self.env.mem_agent.mem.beat_bytes
        for it in self.items:
            exp = it.expect
            if exp is None or not it.msg or exp.desc is None:
                continue
            lo = exp.desc.src_addr
            hi = lo + len(it.msg)
            a, b = max(lo, addr), min(hi, addr + nbytes)
            if a < b:
                self.src_read[it.tag] = self.src_read.get(it.tag, 0) + (b - a)
                if (it.tag, addr) not in self.changed:
                    self.changed.add((it.tag, addr))
                    ev = Event()
                    self.r_wait.setdefault(rid, []).append(ev)
                    cocotb.start_soon(self._change_after(ev, a, b))

    async def _change_after(self, ev, a, b):
        await ev.wait()
        self.env.mem_agent.write(a, self.rng.randbytes(b - a))
        self.n_changes += 1

    async def _r_watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.aclk)
            try:
                if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and \
                        int(dut.m_axi_rlast.value):
                    rid = int(dut.m_axi_rid.value)
                    waits = self.r_wait.get(rid)
                    if waits:
                        waits.pop(0).set()
            except ValueError:
                continue

    async def main(self):
        env = self.env
        sb = env.sb
        self.rng = rng = random.Random(self.SEED)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(5, 200), wr=(5, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        self.src_read = {}
        self.changed = set()
        self.r_wait = {}
        self.n_changes = 0
        mem.read_callbacks.append(self._on_read)
        cocotb.start_soon(self._r_watch())
        for q in range(4):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4)
        for q in (0, 1):
            await self.set_policy(q, True)
        per_q = {q: [] for q in range(4)}
        for i in range(48):
            q = i % 4
            it = make_item(rng, q, rng.choice(("sha256", "sha512", "sha3_256", "shake256")),
                           rng.randint(1024, 4096))
            per_q[q].append(self.mark(it, q < 2, False))
        await self.run_seqs([HceSeqJobs(f"one_read_q{q}", items=per_q[q], rng=rng)
                             for q in range(4)])
        await self.wait_done()
        self.note_submitted()
        twice = []
        for it in self.items:
            got = self.src_read.get(it.tag, 0)
            if got != len(it.msg):
                twice.append((it.vfy, got / len(it.msg)))
                sb.error(f"{it} (verified {it.vfy}): {got} source bytes read for a "
                         f"{len(it.msg)}-byte source (each byte once expected)")
        nfault = sum(1 for it in self.items
                     if any(j.status not in (None, 0) for j in self.vmon.by_tag.get(it.tag, [])))
        self.logger.info("one read stream: %d source changes after their first read; %d jobs "
                         "read their source other than once; %d jobs not OK", self.n_changes,
                         len(twice), nfault)
        if not self.n_changes:
            sb.error("no source part was changed after its read: case not exercised")
