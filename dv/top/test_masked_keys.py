"""test_masked_keys: masked KMAC keys end to end (datacenter_rot_masked; the masking page, "Keys
stay shared" of the option's acceptance list, the key store page and the register map's key and
injection registers).

1. Keys of 1 to 64 bytes in every slot, over the sideband port as two random shares
   (key_data_i xor key_data1_i is the key; neither input alone holds it) and over the CSRs (the
   store splits them with PRNG bits). KEY_DATA reads 0. Masked KMAC128, KMAC256 and KMACXOF jobs
   with random messages of 0 to 8 KiB (rate boundaries and 8 KiB among them) and random S and
   output lengths, each beside the same job unmasked: every output against the model and
   pycryptodome (the scoreboard) and each masked output equal byte for byte to its unmasked
   twin's as read from memory.
2. MASKED_ONLY (policy bit 6): an unmasked KMAC on such a slot ends KEY_POLICY with no output,
   the same job masked runs; a masked job still needs the table's bit (KEY_POLICY without it);
   an HMAC job (never masked) on a MASKED_ONLY slot with its HMAC bit ends KEY_POLICY. The slot
   loaded over both ports.
3. A zeroize racing a masked KMAC job: (a) once the job has run ten blocks (core-command probe)
   it ends KEY_ZEROIZED with no output; (b) at random delays after the submission, over the CSRs
   and the sideband port: each job ends either OK with the full correct MAC or with the key
   error (KEY_ZEROIZED, or KEY_EMPTY when the zeroize landed first), never with a wrong MAC or
   a partial output; the slot ends empty and not pending, and a fresh key on it works.
4. Injection into both key shares: REG_INJECT RAM_KEY without and with bit 7 SHARE1 (INJECT
   reads back bit 7 while armed) before a 64-byte load: a single-bit flip is corrected on the
   FETCH of a masked KMAC (right MAC) and counted in CORR_CNT[key store]; a double-bit flip ends
   the next masked KMAC KEY_ECC with no output, one uncorrectable count and one error-log record
   (RAM id 3), the slot invalid (KEY_STATUS) and the next job KEY_EMPTY.
5. Injection into share bank 1 (REG_INJECT RAM_SHARE_BANK = 8 with SHARE1, INJECT_BITS bank lane
   and data bit, the core running a masked job): a flip in one parity group is retried once
   (one ST_RETRY status word), the job completes with the right digest and CORR_CNT[8] counts
   one corrected event; a flip in both groups ends the job STATE_PARITY with no output, one
   uncorrectable count in CORR_CNT[8] and one error-log record naming RAM id 8; an unmasked job
   on another queue completes beside it.
Every error completion has exactly one error-log record (4 and 5 drain it themselves)."""

from __future__ import annotations

import random

import pyuvm

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_lane_monitor import ST_RETRY
from hce_mac_base_test import HceMacBaseTest
from hce_timing import aclk_cycles

MASKED_FLAG = 0x1          # HceDescriptor.flags_rsvd bit 0: descriptor byte 2 bit 6
INJ_SHARE1 = 1 << 7        # REG_INJECT bit 7: the injection targets share 1
RAM_SHARE_BANK = 8         # error-log RAM id of the share-bank parity
CORE_BLOCK = 1             # core-command op of a block (interfaces page, core commands)
KEY_LENS = (1, 2, 7, 8, 9, 16, 31, 32, 33, 47, 48, 55, 56, 63, 64)
KMAC_POL = tlm.POL_KMAC128 | tlm.POL_KMAC256


def masked(it: HceJobItem) -> HceJobItem:
    it.desc_overrides = dict(it.desc_overrides, flags_rsvd=MASKED_FLAG)
    return it


@pyuvm.test()
class test_masked_keys(HceMacBaseTest):
    SEED = 6201
    MAX_CYCLES = 4_000_000
    STALL_CYCLES = 200_000

    # -- helpers --------------------------------------------------------------------------------
    async def load_shared(self, slot: int, key: bytes, policy: int, via: str) -> None:
        """A load over the CSRs or over the sideband port as two random shares, then until
        KEY_STATUS shows it (the slot has no holder)."""
        if via == "csr" or not key:
            await self.load_key(slot, key, policy, via="csr")
            return
        was_valid = self.keys.slots[slot].valid
        op = self.key_agent.load(slot, key, policy | tlm.POL_SIDEBAND,
                                 share1=self.rng.getrandbits(512) | 1)
        await op.done.wait()
        if not op.taken:
            return
        if was_valid:
            await aclk_cycles(self.env.dut.aclk, 300)
        self.keys.load(slot, key, policy | tlm.POL_SIDEBAND)
        await self.wait_key_regs(f"two-share sideband load of key slot {slot}")

    async def zeroize_shared(self, slot: int, via: str, wait: bool = True) -> None:
        if via == "csr":
            await self.keycsr.zeroize(slot)
        else:
            op = self.key_agent.zeroize(slot, share1=self.rng.getrandbits(512))
            await op.done.wait()
        if wait:
            was_valid = self.keys.slots[slot].valid
            self.keys.zeroize(slot)
            if not was_valid:
                await aclk_cycles(self.env.dut.aclk, 300)
            await self.wait_key_regs(f"zeroize of key slot {slot} ({via})")

    def kmac(self, q, alg, slot, n, out_len=32, xof=False, name="kmac"):
        return self.mac_item(q, tlm.OP_KMAC, alg, slot, self.rng.randbytes(n), out_len,
                             s=self.rng.randbytes(self.rng.randrange(40)), xof=xof, name=name)

    def out_bytes(self, it) -> bytes:
        exp = it.expect
        return self.env.mem_agent.read(exp.dst_buf, len(exp.out_data or b""))

    async def corr_cnt(self, ram: int):
        w = await self.env.csr.read(tlm.REG_CORR_CNT_BASE + 4 * ram)
        return tlm.HceRasModel.counter_fields(w)

    async def arm(self, ram, bit_a, bit_b, dbl, share1, core=0) -> bool:
        """Arm an injection with SHARE1 as given; INJECT must read back what was written while
        it is armed (bit 7 is a register bit in a MASKED_KECCAK build)."""
        env = self.env
        word = tlm.inject_word(ram, dbl, True, core) | (INJ_SHARE1 if share1 else 0)
        await env.csr.write(tlm.REG_INJECT_BITS, tlm.inject_bits_word(bit_a, bit_b))
        await env.csr.write(tlm.REG_INJECT, word)
        got = await env.csr.read(tlm.REG_INJECT)
        if got & tlm.INJ_ARM and got != word:
            env.sb.error(f"INJECT wrote 0x{word:08x}, reads 0x{got:08x} while armed (SHARE1 is "
                         f"bit 7 of a MASKED_KECCAK build)")
            return False
        return True

    # -- the test -------------------------------------------------------------------------------
    async def main(self):
        env = self.env
        csr = env.csr
        sb = env.sb
        await self.require_mac()
        self.rng = random.Random(self.SEED)
        if not self.cfg.masked_keccak:
            sb.error(f"{self.cfg.name} is not a masked Keccak build: run CFG=datacenter_rot_masked")
            return
        if not hasattr(env.dut, "key_data1_i"):
            sb.error("hce_top has no key_data1_i (share 1 of the sideband key): the two-share "
                     "sideband loads cannot run")
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=(q % 2 == 1))
        await self.wait_cores_seeded()
        await self.clear_counters()
        await csr.write(tlm.REG_CORR_CNT_BASE + 4 * RAM_SHARE_BANK, 0)
        self.first = 0
        await self.twins()
        self.first = await self.drain_log("masked and unmasked twins", self.first)
        await self.masked_only()
        self.first = await self.drain_log("MASKED_ONLY", self.first)
        await self.zeroize_mid_job()
        await self.zeroize_random()
        await self.key_injection()
        await self.share_bank_injection()
        await self.check_key_regs("at the end")
        await self.check_counters("at the end")
        await self.check_read_back_zero("at the end")

    async def twins(self):
        rng = self.rng
        env = self.env
        nq, nk = self.cfg.num_queues, self.cfg.num_keys
        keys = {}
        for k in range(nk):
            n = KEY_LENS[k] if k < len(KEY_LENS) else rng.randint(1, 64)
            keys[k] = rng.randbytes(n)
            await self.load_shared(k, keys[k], KMAC_POL, via="sideband" if k % 2 else "csr")
        await self.check_read_back_zero("after the key loads")
        pairs = []
        lens = (0, 1, 135, 136, 137, 167, 168, 169, 8192)
        for i in range(2 * nk):
            alg = ("cshake128", "cshake256")[i % 2]
            slot = (i * 7) % nk
            n = lens[i % len(lens)] if i < len(lens) else rng.randrange(8193)
            xof = i % 3 == 2
            out_len = rng.choice((0, 16, 32, 64, 200, 300)) if not xof or i % 2 else \
                rng.choice((1, 168, 500))
            msg = rng.randbytes(n)
            s = rng.randbytes(rng.randrange(40))
            twin = [self.mac_item(rng.randrange(nq), tlm.OP_KMAC, alg, slot, msg, out_len, s=s,
                                  xof=xof, name=f"kmac{i}_{alg}_{'xof' if xof else 'fix'}_{m}")
                    for m in ("masked", "plain")]
            masked(twin[0])
            pairs.append(twin)
        items = [it for twin in pairs for it in twin]
        rng.shuffle(items)
        await self.run_items(items)
        await self.wait_done()
        compared = 0
        for m, p in pairs:
            if m.expect is None or p.expect is None:
                env.sb.error(f"{m.get_name()}: not predicted")
                continue
            if m.expect.status != tlm.ST_OK or p.expect.status != tlm.ST_OK:
                env.sb.error(f"{m.get_name()}: the model predicts "
                             f"{tlm.STATUS_NAME.get(m.expect.status)} / "
                             f"{tlm.STATUS_NAME.get(p.expect.status)}, OK expected")
                continue
            got_m, got_p = self.out_bytes(m), self.out_bytes(p)
            if got_m != got_p:
                env.sb.error(f"{m.get_name()}: masked output {got_m[:16].hex()}.. differs from "
                             f"the unmasked twin's {got_p[:16].hex()}..")
            compared += 1
        self.logger.info("masked keys: %d masked KMAC jobs compared with their unmasked twins "
                         "(keys of %s bytes)", compared, sorted({len(k) for k in keys.values()}))

    async def masked_only(self):
        rng = self.rng
        sb = self.env.sb
        slot = 0
        cases = []
        for via in ("sideband", "csr"):
            await self.load_shared(slot, rng.randbytes(rng.randint(1, 64)),
                                   KMAC_POL | tlm.POL_HMAC_SHA256 | tlm.POL_MASKED_ONLY, via)
            plain = self.kmac(1, "cshake256", slot, rng.randrange(600), name=f"mo_plain_{via}")
            mk = masked(self.kmac(1, "cshake128", slot, rng.randrange(600),
                                  name=f"mo_masked_{via}"))
            mx = masked(self.kmac(2, "cshake256", slot, rng.randrange(600), 100, xof=True,
                                  name=f"mo_masked_xof_{via}"))
            hm = self.mac_item(2, tlm.OP_HMAC, "sha256", slot, rng.randbytes(100),
                               name=f"mo_hmac_{via}")
            batch = [plain, mk, mx, hm]
            await self.run_items(batch)
            cases += [(plain, tlm.ST_KEY_POLICY), (mk, tlm.ST_OK), (mx, tlm.ST_OK),
                      (hm, tlm.ST_KEY_POLICY)]
        # MASKED_ONLY without the table's KMAC128 bit: a masked KMAC128 is still refused
        await self.load_shared(slot, rng.randbytes(32), tlm.POL_KMAC256 | tlm.POL_MASKED_ONLY,
                               "sideband")
        no_bit = masked(self.kmac(3, "cshake128", slot, 200, name="mo_masked_no_table_bit"))
        ok256 = masked(self.kmac(3, "cshake256", slot, 200, name="mo_masked_kmac256"))
        await self.run_items([no_bit, ok256])
        cases += [(no_bit, tlm.ST_KEY_POLICY), (ok256, tlm.ST_OK)]
        for it, want in cases:
            if it.expect is not None and it.expect.status != want:
                sb.error(f"{it.get_name()}: the model predicts "
                         f"{tlm.STATUS_NAME.get(it.expect.status)}, "
                         f"{tlm.STATUS_NAME.get(want)} expected (MASKED_ONLY rule)")

    async def after_zeroize(self, what, slot, items):
        env = self.env
        for it in items:
            if not await self.wait_until(lambda it=it: self.done(it), 80_000):
                env.sb.error(f"{what}: {it} did not complete")
        if self.keys.slots[slot].valid:
            self.keys.zeroize(slot)
        await self.wait_key_regs(f"{what}: after the job")
        self.first = await self.drain_log(what, self.first)

    async def zeroize_mid_job(self):
        env = self.env
        rng = self.rng
        slot = 1 % self.cfg.num_keys
        for via in ("csr", "sideband"):
            await self.load_shared(slot, rng.randbytes(rng.randint(1, 64)), KMAC_POL, via)
            it = masked(self.kmac(0, "cshake256", slot, 8192, 64, name=f"zero_mid_{via}"))
            await self.run_items([it], wait=False)
            loc = await self.wait_running(it)
            if loc is None:
                continue
            blocks = [0]

            def count(op):
                blocks[0] += op == CORE_BLOCK
                return blocks[0] >= 10
            if not await self.core_cmds(*loc, count):
                env.sb.error(f"zeroize mid-job: ten blocks of {it} never seen")
            if self.done(it):
                env.sb.error("zeroize mid-job: the masked KMAC completed before the zeroize")
            tlm.expect_poisoned(it.expect, tlm.ST_KEY_ZEROIZED, tlm.KEY_STATUS_DETAIL)
            it.expect.dst_len = 0
            await self.zeroize_shared(slot, via, wait=False)
            await self.after_zeroize(f"zeroize of a masked KMAC mid-job ({via})", slot, [it])
        await self.load_shared(slot, rng.randbytes(17), KMAC_POL, "sideband")
        await self.run_items([masked(self.kmac(0, "cshake128", slot, 300, name="after_mid"))])

    async def zeroize_random(self):
        """The zeroize lands at a random point of the job: OK with the right MAC, or the key
        error with no output; never a wrong MAC."""
        env = self.env
        rng = self.rng
        slot = 2 % self.cfg.num_keys
        outcomes = {}
        trials = []
        for t in range(10):
            via = ("csr", "sideband")[t % 2]
            await self.load_shared(slot, rng.randbytes(rng.randint(1, 64)), KMAC_POL, via)
            alg = ("cshake128", "cshake256")[(t // 2) % 2]
            it = masked(self.kmac(t % self.cfg.num_queues, alg, slot, rng.randrange(200, 3000),
                                  rng.choice((32, 64, 200)), xof=t % 3 == 0,
                                  name=f"zero_race{t}_{via}"))
            await self.run_items([it], wait=False)
            if not await self.wait_until(lambda: it.expect is not None, 20_000, step=4):
                env.sb.error(f"{it}: never written into its SQ")
                continue
            await aclk_cycles(env.dut.aclk, rng.randrange(0, 2500))
            tlm.allow_status(it.expect, tlm.ST_KEY_ZEROIZED, tlm.ST_KEY_EMPTY)
            await self.zeroize_shared(slot, via, wait=False)
            await self.after_zeroize(f"zeroize racing masked KMAC {t} ({via})", slot, [it])
            trials.append(it)
        for it in trials:
            if it.expect is not None:
                name = tlm.STATUS_NAME.get(it.expect.status, hex(it.expect.status))
                outcomes[name] = outcomes.get(name, 0) + 1
        self.logger.info("zeroize racing masked KMAC jobs: outcomes %s", outcomes)
        await self.load_shared(slot, rng.randbytes(40), KMAC_POL, "csr")
        await self.run_items([masked(self.kmac(1, "cshake256", slot, 500, name="after_race"))])

    async def key_injection(self):
        env = self.env
        rng = self.rng
        slot = 3 % self.cfg.num_keys
        for share1 in (False, True):
            what = f"key share {1 if share1 else 0}"
            # double-bit: KEY_ECC, slot invalid, one uncorrectable event, one record
            await self.zeroize_shared(slot, "csr")
            if await self.arm(tlm.RAM_KEY, rng.randrange(64), rng.randrange(64, 72), True,
                              share1):
                await self.key_double(slot, what)
            else:
                await env.csr.write(tlm.REG_INJECT, 0)
            if await self.arm(tlm.RAM_KEY, rng.randrange(72), 0, False, share1):
                await self.key_single(slot, what)
            else:
                await env.csr.write(tlm.REG_INJECT, 0)
            await self.zeroize_shared(slot, "sideband")

    async def key_double(self, slot, what):
        """Armed double-bit RAM_KEY injection: the load takes it, the next masked KMAC ends
        KEY_ECC, the slot is invalid, the next job KEY_EMPTY."""
        env = self.env
        rng = self.rng
        await self.load_shared(slot, rng.randbytes(64), KMAC_POL,
                               rng.choice(("csr", "sideband")))
        if await self.wait_fired(f"{what}, double"):
            self.keys.flip(slot, double=True)
        bad = masked(self.kmac(0, "cshake256", slot, 300, name=f"key_ecc_{what}"))
        await self.run_items([bad])
        if bad.expect is not None and bad.expect.status != tlm.ST_KEY_ECC:
            env.sb.error(f"{what}, double: the model predicts "
                         f"{tlm.STATUS_NAME.get(bad.expect.status)}, KEY_ECC expected")
        self.ras.count(tlm.RAM_KEY, uncorr=1)
        await self.check_key_regs(f"after KEY_ECC in {what}")
        nxt = masked(self.kmac(0, "cshake128", slot, 50, name=f"key_empty_{what}"))
        await self.run_items([nxt])
        if nxt.expect is not None and nxt.expect.status != tlm.ST_KEY_EMPTY:
            env.sb.error(f"{what}: after KEY_ECC the model predicts "
                         f"{tlm.STATUS_NAME.get(nxt.expect.status)}, KEY_EMPTY expected")
        self.first = await self.drain_log(f"double-bit flip in {what}", self.first)
        await self.check_counters(f"after a double-bit flip in {what}")

    async def key_single(self, slot, what):
        """Armed single-bit RAM_KEY injection: corrected on the FETCH and counted, right MAC."""
        rng = self.rng
        await self.load_shared(slot, rng.randbytes(64), KMAC_POL,
                               rng.choice(("csr", "sideband")))
        if await self.wait_fired(f"{what}, single"):
            self.keys.flip(slot, double=False)
        await self.run_items([masked(self.kmac(1, "cshake128", slot, 700, 48,
                                               name=f"key_corr_{what}"))])
        self.ras.count(tlm.RAM_KEY, corr=1)
        await self.check_counters(f"after a masked KMAC on a single-bit flip in {what}")
        self.first = await self.drain_log(f"single-bit flip in {what}", self.first)

    async def share_bank_injection(self):
        """RAM_SHARE_BANK with SHARE1 into the core that runs a masked job."""
        env = self.env
        sb = env.sb
        rng = self.rng
        await self.settle_writes()
        base_c, base_u = await self.corr_cnt(RAM_SHARE_BANK)
        want_c, want_u = base_c, base_u
        for dbl in (False, True):
            what = f"share bank 1, {'double' if dbl else 'single'}"
            it = masked(HceJobItem(f"share_bank_{'dbl' if dbl else 'single'}"))
            it.queue = 0
            it.alg = "sha3_512"
            it.msg = rng.randbytes(4096)
            beside = HceJobItem(f"share_bank_beside_{'dbl' if dbl else 'single'}")
            beside.queue = 1
            beside.alg = "sha256"
            beside.msg = rng.randbytes(3000)
            await self.run_items([it, beside], wait=False)
            loc = await self.wait_running(it)
            if loc is None:
                continue
            bit_a, bit_b = rng.randrange(25), rng.randrange(64)
            armed = await self.arm(RAM_SHARE_BANK, bit_a, bit_b, dbl, True, core=loc[0])
            if not armed:
                await env.csr.write(tlm.REG_INJECT, 0)
            elif dbl:
                tlm.expect_poisoned(it.expect, tlm.ST_STATE_PARITY, None)
            fired = armed and await self.wait_fired(what)
            if not await self.wait_until(lambda: self.done(it) and self.done(beside), 80_000):
                sb.error(f"{what}: the jobs did not complete")
            if not fired:
                continue
            retries = sum(1 for s in self.lanemon.status_by_tag.get(it.tag, [])
                          if s == ST_RETRY)
            if retries != (0 if dbl else 1):
                sb.error(f"{what}: {retries} ST_RETRY status words, {0 if dbl else 1} "
                         f"expected")
            if dbl:
                want_u += 1
            else:
                want_c += 1
            await self.settle_writes()
            got = await self.corr_cnt(RAM_SHARE_BANK)
            if got != (want_c, want_u):
                sb.error(f"{what}: CORR_CNT[{RAM_SHARE_BANK}] corrected/uncorrectable {got}, "
                         f"{(want_c, want_u)} expected")
        await self.drain_share_bank_log()

    async def drain_share_bank_log(self):
        """The records since the last drain: each error completion (here the STATE_PARITY of
        the share bank) has one record, naming RAM id 8."""
        env = self.env
        sb = env.sb
        await self.settle_writes()
        errs = list(sb.error_completions[self.first:])
        st = await env.csr.read(tlm.REG_ERRLOG_STATUS)
        n = st & 0xFF
        if n != len(errs):
            sb.error(f"share bank: error log holds {n} records for {len(errs)} error "
                     f"completions")
        for _ in range(n):
            d0 = await env.csr.read(tlm.REG_ERRLOG_DATA0)
            d1 = await env.csr.read(tlm.REG_ERRLOG_DATA1)
            d2 = await env.csr.read(tlm.REG_ERRLOG_DATA2)
            await env.csr.write(tlm.REG_ERRLOG_POP, 1)
            rec = tlm.HceTlm.errlog_fields(d0, d1, d2)
            match = [k for k, (exp, cpl) in enumerate(errs) if exp.queue == rec["queue"] and
                     exp.sq_idx == rec["sq_idx"] and cpl.status == rec["status"]]
            if not match:
                sb.error(f"share bank: error-log record {rec} matches no error completion")
                continue
            exp, cpl = errs.pop(match[0])
            if cpl.status == tlm.ST_STATE_PARITY and rec["ram"] != RAM_SHARE_BANK:
                sb.error(f"share bank: the STATE_PARITY record of {exp.describe()} names RAM "
                         f"id {rec['ram']}, {RAM_SHARE_BANK} (RAM_SHARE_BANK) expected")
        for exp, cpl in errs:
            sb.error(f"share bank: no error-log record for {exp.describe()} [{cpl}]")
        self.first = len(sb.error_completions)
