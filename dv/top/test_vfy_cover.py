"""test_vfy_cover: the compare unit's cover points at the top level (datacenter_rot_verify;
doc/units/verify.rst, Compare unit, Silent-fault injection): a mismatch at the first, at a
middle and at the last word of an output, each ending ST_FAULT with no output byte written, one
error-log record and one count.

The job: a verified SHAKE256 job (queue 0, VERIFY policy) of one absorbed block with a 128-byte
output (16 words, one output burst, so a mismatch anywhere in it leaves no byte written) alone
on an idle engine. The silent fault (INJECT[6], bank lane L, one data bit) fires at the next
Keccak round write of the chosen core:
  first word:  armed on the idle engine before the job (fires in round 0), lane 0;
  last word:   lane 15 armed into the copy's core d eclk after that core's CORE_BLOCK
               command, d swept upward until the mismatch falls on word 15 (the flip lands in
               the permutation's last round) or the fault no longer fires in the job;
  middle word: the same with lane 8 into the primary's core, until word 8.
For every attempt the model gives the outcome of a flip after each round r = 0..23
(hce_hash_model.keccak_f_fault): a fault that fired ends ST_FAULT with kind 0 and an index that
is the first differing word for one of those rounds (round 0 exactly for the first-word row);
one that did not fire (INJECT.arm still set; disarmed) leaves the job ST_OK with the model's
output. Every ST_FAULT: no destination byte written, record byte count 0, one error-log record
(ST_FAULT, RAM_NONE, addr = detail), VFY_FAULT_CNT of the primary's core up by one and no other.
A cover point that no attempt hits fails the test."""

import random

import pyuvm
from cocotb.triggers import RisingEdge

import hce_hash_model as model
import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_seq_qctl import drain_error_log, wait_until
from hce_timing import aclk_cycles
from hce_vfy_base_test import INJ_SILENT, ST_FAULT, HceVfyBaseTest
from hce_vfy_monitor import ROLE_COPY, ROLE_PRIMARY

ALG = "shake256"
OUT_LEN = 128
WORDS = OUT_LEN // 8
SWEEP = 48          # eclk delays tried per timed row


def first_diff(a: bytes, b: bytes):
    for w in range(0, len(a), 8):
        if a[w:w + 8] != b[w:w + 8]:
            return w // 8
    return None


@pyuvm.test()
class test_vfy_cover(HceVfyBaseTest):
    SEED = 7373
    MAX_CYCLES = 1_500_000

    async def main(self):
        env = self.env
        mem = env.mem_agent.mem
        mem.set_latency(rd=(10, 10), wr=(10, 10))
        mem.set_backpressure(0, 0, 0, 0, 0)
        self.rng = random.Random(self.SEED)
        await env.driver.setup_queue(0, sq_log2=3, cq_log2=3)
        await self.set_policy(0, True)
        self.err_first = 0
        self.faults = [await self.fault_count(c) for c in range(self.cfg.num_cores)]
        self.hits = {}
        # first word
        idx = await self.attempt(lane=0, side=None, delay=None, row="first")
        if idx == 0:
            self.hits["first"] = 0
        # last and middle words: timed arms
        for row, lane, side, want in (("last", 15, ROLE_COPY, WORDS - 1),
                                      ("middle", 8, ROLE_PRIMARY, WORDS // 2)):
            fired_once = False
            for d in range(SWEEP):
                idx = await self.attempt(lane, side, d, row)
                if idx == want:
                    self.hits[row] = d
                    break
                if idx is None and fired_once:
                    break        # armed after the permutation: later delays do not fire
                fired_once = fired_once or idx is not None
        for row in ("first", "middle", "last"):
            if row not in self.hits:
                env.sb.error(f"cover point not hit: mismatch at the {row} word")
            else:
                self.record_perf(f"INFO cover mismatch_{row}_word hit (eclk delay "
                                 f"{self.hits[row]})")

    async def attempt(self, lane, side, delay, row):
        """One job with the fault armed; returns the mismatch word index (None: not fired)."""
        env = self.env
        sb = env.sb
        csr = env.csr
        ma = env.mem_agent
        await aclk_cycles(env.dut.aclk, 200)
        bit = self.rng.randrange(64)
        await csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(lane, bit))
        it = HceJobItem(f"cover_{row}_{delay}")
        it.queue = 0
        it.alg = ALG
        it.msg = self.rng.randbytes(self.rng.randint(0, 100))
        it.out_len = OUT_LEN
        self.mark(it, True, False)
        blocks = model.keccak_blocks(ALG, it.msg)
        s0 = model.keccak_absorb_block([0] * 25, blocks[0])
        good = model.keccak_squeeze(model.keccak_f(s0), model.rate_bytes(ALG), OUT_LEN)
        by_round = {}
        for r in range(24):
            bad = model.keccak_squeeze(model.keccak_f_fault(s0, r, lane, 1 << bit),
                                       model.rate_bytes(ALG), OUT_LEN)
            by_round[r] = first_diff(good, bad)
        if delay is None:
            await csr.write(tlm.REG_INJECT, tlm.inject_word(tlm.RAM_STATE_BANK, False, True, 0) |
                            INJ_SILENT)
        sb_first = len(sb.error_completions)
        await env.driver.submit(it)
        exp = it.expect
        if exp.out_data != good:
            sb.error(f"{it}: the model's output and the fault model's differ")
        before = ma.read(exp.dst_addr, exp.dst_len)
        tlm.allow_status(exp, ST_FAULT)
        core = 0
        if delay is not None:
            ok = await wait_until(env, lambda: any(t[3] == side for t in
                                                   self.vmon.runs_of(it.tag)), 20_000, step=1)
            if not ok:
                sb.error(f"{it}: never taken as {side}")
                return None
            t = [t for t in self.vmon.runs_of(it.tag) if t[3] == side][0]
            core = t[1]
            # the run's CORE_BLOCK command on that core (the permutation starts with it)
            while not any(b[0] >= t[0] for b in self.vmon.block_log[core]):
                await RisingEdge(env.dut.eclk)
            for _ in range(delay):
                await RisingEdge(env.dut.eclk)
            await csr.write(tlm.REG_INJECT, tlm.inject_word(tlm.RAM_STATE_BANK, False, True,
                                                            core) | INJ_SILENT)
        await self.wait_done()
        await aclk_cycles(env.dut.aclk, 100)
        v = await csr.read(tlm.REG_INJECT)
        fired = not v & tlm.INJ_ARM
        if not fired:
            await csr.write(tlm.REG_INJECT, 0)
        runs = {t[3]: t for t in self.vmon.runs_of(it.tag)}
        pcore = runs[ROLE_PRIMARY][1] if ROLE_PRIMARY in runs else 0
        cpl = sb.error_completions[sb_first][1] if len(sb.error_completions) > sb_first \
            else None
        what = f"cover {row} (lane {lane} bit {bit}, delay {delay})"
        if not fired:
            if exp.status != tlm.ST_OK:
                sb.error(f"{what}: the fault did not fire, status "
                         f"{tlm.STATUS_NAME.get(exp.status)}")
            self.logger.info("%s: not fired, ST_OK", what)
            return None
        if exp.status != ST_FAULT or cpl is None:
            sb.error(f"{what}: fired, status {tlm.STATUS_NAME.get(exp.status)}; ST_FAULT "
                     f"expected")
            return None
        idx, kind = cpl.detail & 0xFFF, (cpl.detail >> 12) & 3
        legal = {by_round[0]} if delay is None else set(by_round.values())
        if kind != 0 or idx not in legal:
            sb.error(f"{what}: ST_FAULT detail 0x{cpl.detail:04x} (word {idx}, kind {kind}); the "
                     f"model's first differing words for a flip after each round: "
                     f"{sorted(i for i in legal if i is not None)}")
        if ma.read(exp.dst_addr, exp.dst_len) != before or self.dst_written.get(it.tag, 0) or \
                cpl.out_bytes:
            sb.error(f"{what}: output bytes written by an ST_FAULT job (record counts "
                     f"{cpl.out_bytes})")
        self.faults[pcore] += 1
        for c in range(self.cfg.num_cores):
            got = await self.fault_count(c)
            if got != self.faults[c]:
                sb.error(f"{what}: VFY_FAULT_CNT core {c} = {got}, {self.faults[c]} expected")
        await csr.write(tlm.REG_ERR_CAUSE, 0xFF)
        await csr.write(tlm.REG_INTR_RAW, 1 << tlm.INTR_ERR_BIT)
        self.err_first = await drain_error_log(env, self.err_first, what)
        rounds = [r for r, i in by_round.items() if i == idx]
        self.logger.info("%s: ST_FAULT at word %d (a flip after round %s in the model)", what,
                         idx, rounds)
        return idx
