"""test_ras_paths: the RAS paths and the CSR periphery at the top level, from the register map.

1. Registers: FEATURE names SHA-2, SHA-3/SHAKE, cSHAKE, coalescing and the queue counters;
   ERR_CAUSE_EN resets to every cause; CTX_VALID_LO/HI read 0 (no context is valid);
   CTX_INVALIDATE of a slot at or above NUM_CONTEXTS answers SLVERR, of a slot below OKAY;
   KEY_STATUS and KEY_PENDING read 0 with OKAY when FEATURE names the key store (bit 8) and
   answer SLVERR when it does not; RAS_DROPPED reads 0.
2. Scrubbing of the descriptor buffer and the read reorder buffer at interval 1 under random
   traffic on every queue: every job completes correctly, no error-log record, no ECC event;
   then a single-bit flip in the descriptor buffer is corrected and counted, the job is OK.
3. A double-bit state-bank injection through the engine copy of INJECT (core 0, so the one
   SHA-512 job submitted alone runs there; both parity groups of the lane): a read of INJECT
   is forwarded and shows the engine's arm; the job ends STATE_PARITY with one error-log
   record (RAM_STATE_BANK, its queue, SQ index and tag), one uncorrectable state-bank event
   and the job cause in ERR_CAUSE.
4. CPL_CNT and ERR_CNT of every queue equal the records the model saw written.
"""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_seq_bulk import make_item
from hce_seq_random import HceSeqRandom

REG_FEATURE, REG_ERR_CAUSE, REG_ERR_CAUSE_EN = 0x018, 0x04C, 0x050
REG_INJECT, REG_INJECT_BITS, REG_SCRUB_CTRL = 0x460, 0x464, 0x468
REG_CTX_INVALIDATE, REG_CTX_VALID_LO, REG_CTX_VALID_HI = 0x580, 0x584, 0x588
REG_KEY_STATUS = 0x548
REG_KEY_PENDING = 0x54C
FEAT_KEY_STORE = 8
EREG_RAS_DROPPED = 0x824
QREG_CPL_CNT, QREG_ERR_CNT = 0x34, 0x38
RAM_STATE_BANK = 5
OKAY, SLVERR = 0, 2


@pyuvm.test()
class test_ras_paths(HceBaseTest):
    SEED = 909
    MAX_CYCLES = 500_000

    async def raw(self, addr, write=None):
        """Access with the response code returned instead of checked."""
        m = self.env.csr.master
        if write is None:
            rsp = await m.read(addr, 4)
            return int.from_bytes(rsp.data, "little"), int(rsp.resp)
        rsp = await m.write(addr, int(write).to_bytes(4, "little"))
        return None, int(rsp.resp)

    def check(self, cond, msg):
        if not cond:
            self.env.sb.error(msg)

    async def body(self):
        env = self.env
        csr = env.csr
        cfg = self.cfg
        rng = random.Random(self.SEED)
        nq = cfg.num_queues
        # 1. registers
        feat = await csr.read(REG_FEATURE)
        want = 0x7 | 1 << 14 | 1 << 15
        self.check(feat & want == want, f"FEATURE 0x{feat:08x} lacks 0x{want:08x}")
        self.check(await csr.read(REG_ERR_CAUSE_EN) == 0xFF, "ERR_CAUSE_EN reset value")
        self.check(await csr.read(REG_ERR_CAUSE) == 0, "ERR_CAUSE not clear after reset")
        for reg in (REG_CTX_VALID_LO, REG_CTX_VALID_HI):
            value, resp = await self.raw(reg)
            self.check((value, resp) == (0, OKAY), f"0x{reg:03x}: 0x{value:08x} resp {resp}")
        _, resp = await self.raw(REG_CTX_INVALIDATE, 1 << 31 | cfg.num_contexts)
        self.check(resp == SLVERR, f"CTX_INVALIDATE of slot NUM_CONTEXTS answered {resp}")
        _, resp = await self.raw(REG_CTX_INVALIDATE, 1 << 31 | (cfg.num_contexts - 1))
        self.check(resp == OKAY, f"CTX_INVALIDATE of the last slot answered {resp}")
        for reg in (REG_KEY_STATUS, REG_KEY_PENDING):
            value, resp = await self.raw(reg)
            if feat >> FEAT_KEY_STORE & 1:
                self.check((value, resp) == (0, OKAY),
                           f"0x{reg:03x}: 0x{value:08x} resp {resp} after reset")
            else:
                self.check(resp == SLVERR, f"0x{reg:03x} answered {resp} without a key store")
        self.check(await csr.read(EREG_RAS_DROPPED) == 0, "RAS_DROPPED not 0")
        # 2. scrubbing under traffic
        await csr.write(REG_SCRUB_CTRL, 1 | 1 << 16)
        self.check(await csr.read(REG_SCRUB_CTRL) == 1 | 1 << 16, "SCRUB_CTRL read back")
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=(q % 2 == 0))
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 60), wr=(4, 40))
        mem.set_backpressure(0.2, 0.2, 0.2, 0.2, 0.2)
        count = 3 if self.small else 5
        await self.run_seqs([HceSeqRandom(f"scrub{q}", queue=q, count=count, max_len=2500,
                                          rng=random.Random(rng.getrandbits(32)))
                             for q in range(nq)])
        await self.wait_done()
        st = await csr.read(tlm.REG_ERRLOG_STATUS)
        self.check(st == 0, f"ERRLOG_STATUS 0x{st:08x} after scrubbed traffic")
        for ram in range(tlm.NUM_RAM_IDS):
            value = await csr.read(tlm.REG_CORR_CNT_BASE + 4 * ram)
            self.check(value == 0, f"CORR_CNT[{ram}] 0x{value:08x} without an injection")
        # a single-bit flip in the descriptor buffer with the scrubber running: corrected
        # (by the scrubber's write-back or on the launch read), the job completes OK
        await csr.write(REG_INJECT_BITS, rng.randrange(64))  # a data bit of any beat width
        await csr.write(REG_INJECT, 1 | 1 << 5)  # RAM_DESC_BUF, single, arm
        await self.run_seqs([HceSeqRandom("scrub_inj", queue=0, count=2, max_len=300,
                                          rng=random.Random(rng.getrandbits(32)))])
        await self.wait_done()
        value = await csr.read(REG_INJECT)
        self.check(value == 1, f"INJECT 0x{value:08x}: the descriptor buffer's flip not fired")
        value = await csr.read(tlm.REG_CORR_CNT_BASE + 4 * 1)
        self.check(value & 0xFFFF >= 1 and value >> 16 == 0,
                   f"CORR_CNT[DESC_BUF] 0x{value:08x}: corrected events expected only")
        await csr.write(tlm.REG_CORR_CNT_BASE + 4 * 1, 0)
        st = await csr.read(tlm.REG_ERRLOG_STATUS)
        self.check(st == 0, f"ERRLOG_STATUS 0x{st:08x} after a corrected flip")
        await csr.write(REG_SCRUB_CTRL, 0x0100_0000)
        # 3. state-bank injection through the engine copy
        await csr.write(REG_INJECT_BITS, 3 | 5 << 8)  # bank lane 3, bit 5 (and 37)
        arm = RAM_STATE_BANK | 1 << 4 | 1 << 5
        await csr.write(REG_INJECT, arm)
        value = await csr.read(REG_INJECT)
        self.check(value == arm, f"INJECT reads 0x{value:08x} (engine copy), 0x{arm:08x} expected")
        # SHA-512 uses both 32-bit halves of the bank lane: the double flip (bits 5 and 37)
        # hits both parity groups, an uncorrectable state-bank event.
        item = make_item(rng, 0, "sha512", 200)
        await env.driver.submit(item, ring=False)
        exp = item.expect
        exp.status = tlm.ST_STATE_PARITY
        exp.out_bytes = 0
        exp.out_data = None
        exp.detail = None
        env.driver.ring_doorbell(0)
        await self.wait_done()
        st = await csr.read(tlm.REG_ERRLOG_STATUS)
        self.check(st & 0xFF == 1, f"ERRLOG_STATUS 0x{st:08x}: one record expected")
        if st & 0xFF:
            d0 = await csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await csr.read(tlm.REG_ERRLOG_DATA2)
            rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
            want = {"status": tlm.ST_STATE_PARITY, "ram": RAM_STATE_BANK, "queue": 0,
                    "tag": item.tag, "sq_idx": item.sq_idx}
            for k, v in want.items():
                self.check(rec[k] == v, f"parity record {k} 0x{rec[k]:x}, 0x{v:x} expected")
            self.check(not d0 >> 15 & 1, "a job's record flagged as no-job")
            await csr.write(tlm.REG_ERRLOG_POP, 0)
        value = await csr.read(tlm.REG_CORR_CNT_BASE + 4 * RAM_STATE_BANK)
        self.check(value >> 16 == 1, f"CORR_CNT[STATE_BANK] 0x{value:08x}: one uncorrectable")
        cause = await csr.read(REG_ERR_CAUSE)
        self.check(cause == 1, f"ERR_CAUSE 0x{cause:x} after one job record")
        intr = await csr.read(tlm.REG_INTR_RAW)
        self.check(intr >> 16 & 1, "INTR_RAW[16] not set by the job record")
        await csr.write(REG_ERR_CAUSE, 0x7)
        await csr.write(tlm.REG_INTR_RAW, 1 << 16)
        await csr.write(REG_INJECT, 0)
        self.check(await csr.read(REG_INJECT) == 0, "INJECT not disarmed")
        # 4. per-queue counters
        for q in range(nq):
            qm = env.model.queues[q]
            cpl = await csr.qread(q, QREG_CPL_CNT)
            err = await csr.qread(q, QREG_ERR_CNT)
            self.check(cpl == qm.cq_written_abs, f"q{q} CPL_CNT {cpl}, {qm.cq_written_abs} "
                       f"records written")
            self.check(err == qm.err_count, f"q{q} ERR_CNT {err}, {qm.err_count} error records")
