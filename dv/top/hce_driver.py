"""Software-side driver of the Abacus-HCE top-level testbench.

Acts as the host driver would: builds SQ and CQ rings in memory, writes 64-byte descriptors
into the SQ, rings the SQ-tail doorbell, waits on irq_cq_o (or polls memory), pops CQ entries
by their phase bit and writes the CQ head back. Every descriptor is handed to the reference
model (hce_tlm) for its expected completion before the doorbell is rung. The driver also
watches every AXI write the engine makes (through the memory's write callback): CQ record
writes are checked for ring order, phase, overflow and data-before-record ordering, and any
write outside a live destination buffer or a CQ ring is an error.
"""

from __future__ import annotations

import collections
import random
from typing import Dict, List, Optional

import cocotb
from cocotb.triggers import Event
from pyuvm import uvm_driver

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_timing import aclk_cycles

DST_GUARD = 32  # guard bytes before and after each destination buffer
# A record that must raise the CQ interrupt makes irq_cq_o legal on a polling queue for this many
# aclk cycles after the record's write (BRESP latency, CQ event, INTR_RAW, registered output).
IRQ_ALLOW_CYCLES = 1000


class _QueueSw:
    """Software state of one queue (what the host driver keeps)."""

    def __init__(self, q: int):
        self.q = q
        self.sq_tail_abs = 0
        self.cq_head_abs = 0
        self.irq_mode = True
        self.cq_hold = 0           # max random cycles before the CQ head is written back
        self.doorbell = Event()
        self.doorbell_written_abs = 0
        self.irq_seen_cycles: List[int] = []
        self.irq_rises = 0
        self.records_popped = 0
        self.tasks = []
        self.active = False
        self.backlog = collections.deque()  # items the sequences handed over, not yet in the SQ
        self.in_submit = 0                  # items waiting for SQ space inside submit()
        self.backlog_event = Event()
        self.irq_allowed_until = -1         # polling queue: irq_cq_o legal up to this cycle


class HceDriver(uvm_driver):
    """uvm_driver: takes HceJobItem from the sequencer and submits it as software would."""

    def build_phase(self):
        self.dut = None
        self.csr = None
        self.mem_agent = None
        self.model: Optional[tlm.HceTlm] = None
        self.sb = None
        self.rng = random.Random(0)
        self.qs: Dict[int, _QueueSw] = {}
        self.tag_counter = 0
        self.tag_salt = 0
        self.violations: List[str] = []
        self.record_observers = []   # callables (q, cpl, cycle) on each record write
        self.record_write_cycle: Dict[tuple, int] = {}
        self.poll_interval = 16
        self.failed_record_writes = []  # (queue, cycle, bytes) of CQ writes that got an error

    def attach(self, dut, csr, mem_agent, model, sb, rng):
        self.dut = dut
        self.csr = csr
        self.mem_agent = mem_agent
        self.model = model
        self.sb = sb
        self.rng = rng
        self.tag_salt = rng.randrange(1 << 12)
        mem_agent.mem.write_callbacks.append(self._on_axi_write)
        mem_agent.mem.read_callbacks.append(self._on_axi_read)

    @property
    def mem(self):
        return self.mem_agent.mem

    def now(self) -> int:
        return self.mem.now()

    # -- engine and queue setup ---------------------------------------------------------------
    async def enable_engine(self, on: bool = True):
        await self.csr.write(tlm.REG_CTRL, 1 if on else 0)
        self.model.engine_enabled = on

    async def setup_queue(self, q: int, sq_log2: int = 4, cq_log2: int = 4,
                          halt_policy: bool = False, weight: int = 1, irq_mode: bool = True,
                          cq_hold: int = 0, enable: bool = True, reuse_rings: bool = False):
        """Place fresh rings in memory (reuse_rings: the queue's present rings, cleared),
        program the queue registers and start its software tasks (doorbell writer and CQ
        consumer)."""
        ma = self.mem_agent
        if reuse_rings:
            sq_base = self.model.queues[q].sq_base
            cq_base = self.model.queues[q].cq_base
        else:
            sq_base = ma.alloc((1 << sq_log2) * tlm.DESC_BYTES, align=64)
            cq_base = ma.alloc((1 << cq_log2) * tlm.CPL_BYTES, align=self.rng.choice((16, 64)))
        ma.fill(sq_base, (1 << sq_log2) * tlm.DESC_BYTES, 0)
        ma.fill(cq_base, (1 << cq_log2) * tlm.CPL_BYTES, 0)
        self.model.queues[q].configure(sq_base, cq_base, sq_log2, cq_log2, halt_policy, weight)
        self.model.queues[q].enabled = False
        sw = _QueueSw(q)
        sw.irq_mode = irq_mode
        sw.cq_hold = cq_hold
        old = self.qs.get(q)
        if old:
            for t in old.tasks:
                t.cancel()
        self.qs[q] = sw
        await self.csr.qwrite(q, tlm.QREG_CTRL, 0)
        await self.csr.qwrite(q, tlm.QREG_SQ_BASE_LO, sq_base & 0xFFFFFFFF)
        await self.csr.qwrite(q, tlm.QREG_SQ_BASE_HI, sq_base >> 32)
        await self.csr.qwrite(q, tlm.QREG_CQ_BASE_LO, cq_base & 0xFFFFFFFF)
        await self.csr.qwrite(q, tlm.QREG_CQ_BASE_HI, cq_base >> 32)
        await self.csr.qwrite(q, tlm.QREG_SIZE, sq_log2 | (cq_log2 << 8))
        await self.csr.qwrite(q, tlm.QREG_CQ_HEAD, 0)
        await self.csr.qwrite(q, tlm.QREG_SQ_TAIL, 0)
        if enable:
            await self.enable_queue(q)
        sw.tasks = [cocotb.start_soon(self._doorbell_loop(sw)),
                    cocotb.start_soon(self._consumer_loop(sw)),
                    cocotb.start_soon(self._submit_loop(sw))]
        sw.active = True

    async def enable_queue(self, q: int, on: bool = True):
        qm = self.model.queues[q]
        val = (1 if on else 0) | ((1 if qm.halt_policy else 0) << 1) | ((qm.weight & 0xFF) << 8)
        await self.csr.qwrite(q, tlm.QREG_CTRL, val)
        qm.enabled = on

    async def restart_queue(self, q: int):
        await self.csr.qwrite(q, tlm.QREG_CMD, 1)
        self.model.restart(q)

    def stop_all(self):
        """Stop software tasks (before a reset). The rings stay known, so records the engine
        writes before the reset takes effect are still checked as records."""
        for sw in self.qs.values():
            for t in sw.tasks:
                t.cancel()
            sw.tasks = []
            sw.active = False
            sw.backlog.clear()
            sw.in_submit = 0

    def forget_queues(self):
        """After a reset: outstanding jobs are dropped and the old rings are no longer live, so
        any later write into them is a stray write."""
        self.stop_all()
        self.qs.clear()
        self.record_write_cycle.clear()

    # -- submission ---------------------------------------------------------------------------
    async def run_phase(self):
        # Software keeps a list of requests per queue above its ring: an item for a full queue
        # waits there without holding back the items for other queues.
        while True:
            item = await self.seq_item_port.get_next_item()
            sw = self.qs.get(item.queue)
            if sw is None:
                self.violations.append(f"{item}: submitted to queue {item.queue}, which is not "
                                       f"set up")
            else:
                sw.backlog.append(item)
                sw.backlog_event.set()
            self.seq_item_port.item_done()

    async def _submit_loop(self, sw: _QueueSw):
        while True:
            if not sw.backlog:
                sw.backlog_event.clear()
                await sw.backlog_event.wait()
                continue
            item = sw.backlog.popleft()
            await self.submit(item)

    def pending(self) -> int:
        """Items handed to the driver and not yet placed in their SQ."""
        return sum(len(sw.backlog) + sw.in_submit for sw in self.qs.values())

    def _next_tag(self) -> int:
        self.tag_counter += 1
        return ((self.tag_salt << 20) | self.tag_counter) & 0xFFFFFFFF

    async def submit(self, item: HceJobItem, ring: bool = True):
        """Place the item's buffers and descriptor, predict it, and mark the doorbell."""
        q = item.queue
        sw = self.qs[q]
        qm = self.model.queues[q]
        # Completions arrive out of order: the next slot is reused only after its own
        # completion, so an SQ index names one outstanding job.
        sw.in_submit += 1
        while qm.sq_free() == 0 or (sw.sq_tail_abs % qm.sq_size) in qm.outstanding:
            await aclk_cycles(self.dut.aclk, 16)
        sw.in_submit -= 1
        ma = self.mem_agent
        alg = item.alg
        msg = item.msg
        # The source buffer spans at least the bytes the descriptor names: an invalid case whose
        # src_len override exceeds the message keeps that whole range clear of every other
        # buffer, so a read that overlaps it can only be a read for this descriptor.
        src_room = len(msg)
        ovr_src_len = item.desc_overrides.get("src_len")
        if isinstance(ovr_src_len, int):
            src_room = max(src_room, ovr_src_len)
        src = ma.alloc(src_room, align=item.src_align, offset=item.src_offset)
        ma.write(src, msg)
        aux = 0
        if item.n or item.s:
            aux = ma.alloc(len(item.n) + len(item.s), align=8, offset=self.rng.randrange(8),
                           gap=128 if item.err_kind == "aux" else None)
            ma.write(aux, item.n + item.s)
        out_len = item.out_len or tlm.DIGEST_BYTES.get(alg, 32)
        sflags = item.session_flags
        if sflags is not None and not sflags & (tlm.FLAG_LAST | tlm.FLAG_SQUEEZE):
            out_len = 0   # a FIRST or update part writes no output
        dst_base = ma.alloc(out_len + 2 * DST_GUARD, align=item.dst_align,
                            offset=(item.dst_offset - DST_GUARD) % item.dst_align)
        dst = dst_base + DST_GUARD
        ma.fill(dst_base, out_len + 2 * DST_GUARD)
        item.tag = self._next_tag()
        if not sw.irq_mode:
            item.irq = False  # a polling queue asks for no interrupt
        flags = tlm.FLAG_FIRST | tlm.FLAG_LAST if sflags is None else sflags
        if item.irq:
            flags |= tlm.FLAG_IRQ
        if item.fence:
            flags |= tlm.FLAG_FENCE
        if item.xof:
            flags |= tlm.FLAG_XOF
        d = tlm.HceDescriptor(op=item.op, alg=tlm.ALG_CODE.get(alg, 1), flags=flags,
                              tag=item.tag, out_len=item.out_len, src_addr=src, dst_addr=dst,
                              aux_addr=aux, src_len=len(msg), aux_len0=len(item.n),
                              aux_len1=len(item.s), ctx_slot=item.ctx_slot,
                              key_slot=item.key_slot)
        for k, v in item.desc_overrides.items():
            setattr(d, k, v(getattr(d, k)) if callable(v) else v)
        sq_idx = sw.sq_tail_abs % qm.sq_size
        item.sq_idx = sq_idx
        slot = qm.sq_slot_addr(sq_idx)
        item.err_ranges = []
        if item.err_kind:
            item.err_ranges = self._err_ranges_for(item, slot, src, len(msg), dst, out_len,
                                                   aux)
            for rng in item.err_ranges:
                self.model.add_err_range(rng)
        ma.write(slot, d.pack())
        exp = self.model.predict(q, sq_idx, d, ma.read)
        exp.item = item
        exp.doorbell_abs = sw.sq_tail_abs + 1  # the tail value that announces this slot
        exp.dst_buf = dst
        exp.dst_guard_lo = dst_base
        exp.dst_guard_hi = dst + out_len + DST_GUARD
        self.model.submit(q, exp)
        self.sb.expect(exp)
        item.expect = exp
        sw.sq_tail_abs += 1
        if ring:
            sw.doorbell.set()

    def ring_doorbell(self, q: int):
        self.qs[q].doorbell.set()

    def _err_ranges_for(self, item, slot, src, src_len, dst, out_len, aux):
        if item.err_kind == "desc":
            bb = self.mem.beat_bytes
            beats = tlm.DESC_BYTES // bb
            tag_beat = 8 // bb   # the tag is bytes 8-11 of the descriptor
            other = 5 - item.err_resp   # SLVERR <-> DECERR
            if item.err_desc_beats == "all":
                plan = [(0, beats, item.err_resp)]
            elif item.err_desc_beats == "tag_beat":
                plan = [(tag_beat, tag_beat + 1, item.err_resp)]
            elif item.err_desc_beats == "late_beats":
                assert beats - 2 > tag_beat
                plan = [(beats - 2, beats - 1, item.err_resp), (beats - 1, beats, other)]
            else:
                raise ValueError(item.err_desc_beats)
            return [tlm.HceErrRange(slot + b0 * bb, slot + b1 * bb, resp, True, False)
                    for b0, b1, resp in plan]
        if item.err_kind == "src":
            assert src_len >= 192, "a source error needs a source of 192 bytes or more"
            lo = (src + src_len // 2) & ~63
            return [tlm.HceErrRange(lo, lo + 64, item.err_resp, True, False)]
        if item.err_kind == "aux":
            assert aux, "an auxiliary-read error needs cSHAKE N or S"
            return [tlm.HceErrRange(aux, aux + len(item.n) + len(item.s), item.err_resp, True,
                                    False)]
        if item.err_kind == "dst":
            return [tlm.HceErrRange(dst, dst + out_len, item.err_resp, False, True)]
        raise ValueError(item.err_kind)

    async def _doorbell_loop(self, sw: _QueueSw):
        qm = self.model.queues[sw.q]
        while True:
            await sw.doorbell.wait()
            sw.doorbell.clear()
            await aclk_cycles(self.dut.aclk, self.rng.choice((1, 1, 2, 5, 20)))
            tail = sw.sq_tail_abs
            if tail != sw.doorbell_written_abs:
                # counted before the write: the engine may fetch from its handshake on
                sw.doorbell_written_abs = tail
                await self.csr.qwrite(sw.q, tlm.QREG_SQ_TAIL, tail % qm.sq_size)
                self.last_doorbell_cycle = self.now()

    # -- completions --------------------------------------------------------------------------
    def _irq_bit(self, q: int) -> int:
        try:
            return (int(self.dut.irq_cq_o.value) >> q) & 1
        except ValueError:
            return 0

    async def _consumer_loop(self, sw: _QueueSw):
        q = sw.q
        qm = self.model.queues[q]
        fallback = 0
        while True:
            await aclk_cycles(self.dut.aclk, self.poll_interval)
            if sw.irq_mode:
                fallback += self.poll_interval
                if self._irq_bit(q):
                    sw.irq_rises += 1
                    sw.irq_seen_cycles.append(self.now())
                    await self.csr.write(tlm.REG_INTR_RAW, 1 << q)
                    # this clear may also have taken a later record's interrupt
                    sw.irq_seen_cycles.append(self.now())
                elif fallback < 512:
                    continue
                fallback = 0
            elif self._irq_bit(q):
                # a polling queue: only a record that must raise the interrupt (a direct
                # completion) makes it legal
                if self.now() > sw.irq_allowed_until:
                    self.violations.append(f"cycle {self.now()}: q{q}: irq_cq_o set although "
                                           f"no record of the queue asked for an interrupt")
                sw.irq_rises += 1
                sw.irq_seen_cycles.append(self.now())
                await self.csr.write(tlm.REG_INTR_RAW, 1 << q)
            popped = 0
            while True:
                head = sw.cq_head_abs
                raw = self.mem_agent.read(qm.cq_slot_addr(head), tlm.CPL_BYTES)
                cpl = tlm.HceCompletion.unpack(raw)
                if cpl.phase != qm.phase_of(head, qm.cq_size):
                    break
                self._check_irq_timing(sw, q, cpl)
                self.sb.completion(q, cpl, self.now())
                sw.cq_head_abs += 1
                sw.records_popped += 1
                popped += 1
            if popped:
                if sw.cq_hold:
                    await aclk_cycles(self.dut.aclk, self.rng.randint(1, sw.cq_hold))
                # The model takes the new head before the write: the engine may use the freed
                # slots from the write's handshake on, before its response returns.
                qm.cq_head_abs = sw.cq_head_abs
                await self.csr.qwrite(q, tlm.QREG_CQ_HEAD, sw.cq_head_abs % qm.cq_size)

    def _check_irq_timing(self, sw, q, cpl):
        """An irq-flagged record must be followed by irq_cq_o within 400 aclk cycles (or by
        a clear of the queue's raw bit, which may have taken it before it was sampled)."""
        exp = self.model.queues[q].outstanding.get(cpl.sq_idx)
        if not sw.irq_mode or exp is None or not exp.irq:
            return
        wr = self.record_write_cycle.get((q, cpl.sq_idx, cpl.tag))
        if wr is None:
            return
        if self.now() - wr > 400 and not any(c >= wr for c in sw.irq_seen_cycles):
            self.violations.append(f"q{q}: no irq_cq_o within 400 cycles of the record of "
                                   f"sq_idx {cpl.sq_idx} (irq flag set; "
                                   f"{tlm.STATUS_NAME.get(cpl.status)}; {exp.describe()})")

    # -- AXI read observation -------------------------------------------------------------------
    def _on_axi_read(self, rid, addr, beats, cycle):
        """Descriptor reads (ID class 1, index = queue): inside the queue's SQ ring, at most
        four descriptors, never across the ring end, only slots software has submitted and
        announced with a doorbell and whose job has not completed."""
        if (rid >> 4) != 1:
            return
        q = rid & 0xF
        sw = self.qs.get(q)
        if sw is None:
            self.violations.append(f"descriptor read ARID 0x{rid:x} for an unconfigured queue")
            return
        qm = self.model.queues[q]
        nbytes = beats * self.mem.beat_bytes
        ring_lo = qm.sq_base
        ring_hi = qm.sq_base + qm.sq_size * tlm.DESC_BYTES
        if not (ring_lo <= addr and addr + nbytes <= ring_hi):
            self.violations.append(f"q{q}: descriptor read 0x{addr:x}+{nbytes} outside the SQ "
                                   f"ring 0x{ring_lo:x}..0x{ring_hi:x}")
            return
        if addr % tlm.DESC_BYTES or nbytes % tlm.DESC_BYTES:
            self.violations.append(f"q{q}: descriptor read 0x{addr:x}+{nbytes} not whole "
                                   f"descriptors")
        if nbytes > 4 * tlm.DESC_BYTES:
            self.violations.append(f"q{q}: descriptor read of {nbytes // 64} descriptors (at "
                                   f"most 4 prefetched per queue)")
        first = (addr - ring_lo) // tlm.DESC_BYTES
        for k in range(nbytes // tlm.DESC_BYTES):
            idx = first + k
            exp = qm.outstanding.get(idx)
            if exp is None:
                self.violations.append(f"q{q}: descriptor read of SQ slot {idx}, which holds "
                                       f"no submitted, uncompleted descriptor")
            elif getattr(exp, "doorbell_abs", None) is not None and \
                    exp.doorbell_abs > sw.doorbell_written_abs:
                self.violations.append(f"q{q}: descriptor read of SQ slot {idx} before its "
                                       f"doorbell")

    # -- AXI write observation ------------------------------------------------------------------
    def _on_axi_write(self, awid, writes, resp, cycle):
        if not writes:
            return
        # merge contiguous runs (a record may span two 64-bit beats)
        runs = []
        for a, d in sorted(writes):
            if runs and runs[-1][0] + len(runs[-1][1]) == a:
                runs[-1] = (runs[-1][0], runs[-1][1] + d)
            else:
                runs.append((a, bytes(d)))
        for a, d in runs:
            self._classify_write(a, d, resp, cycle, awid)

    def _cq_of(self, a: int):
        for q, sw in self.qs.items():
            qm = self.model.queues[q]
            if qm.cq_base <= a < qm.cq_base + qm.cq_size * tlm.CPL_BYTES:
                return q, qm
        return None, None

    def _classify_write(self, a, d, resp, cycle, awid):
        q, qm = self._cq_of(a)
        if qm is not None and resp:
            # the memory dropped it: no record exists (record-write error case)
            self.failed_record_writes.append((q, cycle, bytes(d)))
            return
        if qm is not None:
            if (a - qm.cq_base) % tlm.CPL_BYTES or len(d) % tlm.CPL_BYTES:
                self.violations.append(f"q{q}: partial CQ record write at 0x{a:x} len {len(d)}")
                return
            if a + len(d) > qm.cq_base + qm.cq_size * tlm.CPL_BYTES:
                self.violations.append(f"q{q}: CQ record write past the ring end at 0x{a:x}")
            for off in range(0, len(d), tlm.CPL_BYTES):
                self._on_record(q, qm, a + off, d[off:off + tlm.CPL_BYTES], cycle, awid)
            return
        for exp in self.sb.live_expectations():
            if exp.dst_len and exp.dst_addr <= a and a + len(d) <= exp.dst_addr + exp.dst_len:
                return
            lo, hi = getattr(exp, "scratch", (0, 0))
            if lo <= a and a + len(d) <= hi:
                # a TREE job's spill burst: one 64-byte entry, ID {IDC_SPILL, core}
                if a % tlm.SPILL_ENTRY_BYTES or len(d) != tlm.SPILL_ENTRY_BYTES or \
                        (awid >> 4) != 2:
                    self.violations.append(f"spill write at 0x{a:x} len {len(d)} awid "
                                           f"0x{awid:x}: one aligned 64-byte entry with ID "
                                           f"class 2 expected")
                return
        self.violations.append(f"stray write at 0x{a:x} len {len(d)} awid 0x{awid:x} (outside "
                               f"every live destination buffer and CQ ring)")

    def _on_record(self, q, qm, addr, rec, cycle, awid):
        slot = (addr - qm.cq_base) // tlm.CPL_BYTES
        abs_idx, errs = qm.record_written(slot)
        self.violations.extend(errs)
        cpl = tlm.HceCompletion.unpack(rec)
        want = qm.phase_of(abs_idx, qm.cq_size)
        if cpl.phase != want:
            self.violations.append(f"q{q}: record in CQ index {abs_idx} has phase {cpl.phase}, "
                                   f"{want} expected")
        if (awid >> 4) != 1 or (awid & 0xF) != q:
            self.violations.append(f"q{q}: record write AWID 0x{awid:x}, class 1 index {q} "
                                   f"expected")
        exp = qm.outstanding.get(cpl.sq_idx)
        if exp is not None and exp.dst_len:
            for lo, hi, bid in self.mem.pending_b:
                if lo < exp.dst_addr + exp.dst_len and exp.dst_addr < hi:
                    self.violations.append(f"q{q}: record of sq_idx {cpl.sq_idx} written before "
                                           f"the BRESP of its data write at 0x{lo:x}")
                    break
        sc_lo, sc_hi = getattr(exp, "scratch", (0, 0)) if exp is not None else (0, 0)
        for lo, hi, bid in self.mem.pending_b if sc_hi > sc_lo else ():
            if lo < sc_hi and sc_lo < hi:
                self.violations.append(f"q{q}: record of sq_idx {cpl.sq_idx} written before "
                                       f"the BRESP of its spill write at 0x{lo:x}")
                break
        self.record_write_cycle[(q, cpl.sq_idx, cpl.tag)] = cycle
        sw = self.qs.get(q)
        if sw is not None and exp is not None and exp.irq:
            sw.irq_allowed_until = max(sw.irq_allowed_until, cycle + IRQ_ALLOW_CYCLES)
        for obs in self.record_observers:
            obs(q, cpl, cycle)
