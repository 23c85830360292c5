"""test_key_status: the key statuses of HMAC and KMAC jobs and the key registers.

* KEY_EMPTY: HMAC and KMAC jobs on a slot never loaded and on a zeroized slot.
* KEY_POLICY for each policy bit: for hmac_sha256 (HMAC-SHA-224 and -256), hmac_sha512
  (HMAC-SHA-384, -512, -512/224, -512/256), kmac128 and kmac256, a slot with every other bit set
  refuses the job, and the same key with the bit alone runs it (OK, checked MAC).
* KEY_ZEROIZED: a zeroize over the sideband port while a long HMAC job holds the slot.
* KEY_ECC: REG_INJECT with RAM_KEY (double) armed before a 64-byte key load flips two bits of a
  word of that slot (INJECT arm clears when it fires); the next HMAC job ends KEY_ECC with no
  output, the slot is invalid (KEY_STATUS), CORR_CNT[key store] counts one uncorrectable event,
  the error log holds the record (RAM id 3), and the next job on the slot ends KEY_EMPTY. A
  single-bit injection is corrected on every FETCH and counted: a one-shot KMAC (one FETCH)
  counts one, a one-shot HMAC (ipad and opad FETCH) two more, both with correct MACs.
* Read-back: KEY_DATA reads 0 before a commit, after it and after jobs.
* CTX_INVALID after a zeroize between session parts: an HMAC and a KMAC session whose key slot
  is zeroized after the FIRST part and loaded again with the same key: the next parts end
  CTX_INVALID (detail = context slot; the generation changed), once with the context still
  resident on its core-lane and once restored from the store (every core given other jobs in
  between); without the reload they end KEY_EMPTY.
* Slot indexes at NUM_KEYS: KEY_CTRL commit and KEY_ZEROIZE answer SLVERR and change nothing;
  a sideband load of such a slot is taken and dropped; a descriptor key slot at NUM_KEYS is
  DESC_INVALID (detail 10).
Every error completion has exactly one error-log record; every status writes no destination
byte (guard pattern)."""

import random

import pyuvm

import hce_tlm as tlm
from hce_mac_base_test import HceMacBaseTest
from hce_timing import aclk_cycles

POLICY_CASES = (
    (tlm.POL_HMAC_SHA256, tlm.OP_HMAC, ("sha224", "sha256")),
    (tlm.POL_HMAC_SHA512, tlm.OP_HMAC, ("sha384", "sha512", "sha512_224", "sha512_256")),
    (tlm.POL_KMAC128, tlm.OP_KMAC, ("cshake128",)),
    (tlm.POL_KMAC256, tlm.OP_KMAC, ("cshake256",)),
)


@pyuvm.test()
class test_key_status(HceMacBaseTest):
    SEED = 3401
    MAX_CYCLES = 1_200_000

    def job(self, rng, op, alg, slot, n=40, q=0, **kw):
        s = rng.randbytes(rng.randrange(12)) if op == tlm.OP_KMAC else b""
        return self.mac_item(q, op, alg, slot, rng.randbytes(n), s=s,
                             name=f"{alg}_slot{slot}", **kw)

    async def main(self):
        env = self.env
        await self.require_mac(sessions=True)
        rng = random.Random(self.SEED)
        nq, nk = self.cfg.num_queues, self.cfg.num_keys
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q % 2 == 0))
        await self.clear_counters()
        first = 0
        first = await self.empty_and_readback(rng, first)
        first = await self.policy_bits(rng, first)
        first = await self.zeroized(rng, first)
        first = await self.key_ecc(rng, first)
        first = await self.zeroize_between_parts(rng, first)
        first = await self.slot_range(rng, first)
        await self.check_key_regs("at the end")
        await self.check_counters("at the end")

    async def empty_and_readback(self, rng, first):
        env = self.env
        nk = self.cfg.num_keys
        # every slot is empty after reset
        await self.check_key_regs("after reset")
        items = [self.job(rng, tlm.OP_HMAC, "sha256", 0),
                 self.job(rng, tlm.OP_KMAC, "cshake256", nk - 1)]
        await self.run_items(items)
        # KEY_DATA is write-only: it reads 0 before the commit as well as after it
        key = rng.randbytes(64)
        for w, word in enumerate(tlm.key_data_words(key)):
            await env.csr.write(tlm.REG_KEY_DATA_BASE + 4 * w, word)
        await self.check_read_back_zero("KEY_DATA written, before the commit")
        await env.csr.write(tlm.REG_KEY_CTRL, tlm.key_ctrl_word(0, 64, tlm.POL_ALL))
        self.keys.load(0, key, tlm.POL_ALL)
        await self.wait_key_regs("CSR load of slot 0")
        await self.check_read_back_zero("after the commit")
        await self.run_items([self.job(rng, tlm.OP_HMAC, "sha512_256", 0)])
        await self.check_read_back_zero("after an HMAC job")
        # zeroized over the sideband port: KEY_EMPTY again
        await self.zeroize_key(0, via="sideband")
        await self.run_items([self.job(rng, tlm.OP_HMAC, "sha384", 0),
                              self.job(rng, tlm.OP_KMAC, "cshake128", 0)])
        return await self.drain_log("KEY_EMPTY", first)

    async def policy_bits(self, rng, first):
        slot = 1 % self.cfg.num_keys
        for bit, op, algs in POLICY_CASES:
            key = self.random_key(rng)
            await self.load_key(slot, key, tlm.POL_ALL & ~bit, via=rng.choice(("csr",
                                                                               "sideband")))
            await self.run_items([self.job(rng, op, alg, slot) for alg in algs])
            await self.load_key(slot, key, bit, via=rng.choice(("csr", "sideband")))
            await self.run_items([self.job(rng, op, alg, slot) for alg in algs])
        return await self.drain_log("KEY_POLICY", first)

    async def zeroized(self, rng, first):
        """A long HMAC job holds the slot; a sideband zeroize kills it (KEY_ZEROIZED), the slot
        is then empty and not pending."""
        env = self.env
        slot = 0
        await self.load_key(slot, rng.randbytes(64), tlm.POL_ALL)
        it = self.job(rng, tlm.OP_HMAC, "sha512", slot, n=8192)
        await self.run_items([it], wait=False)
        if await self.wait_running(it) is None:
            return first
        await aclk_cycles(env.dut.aclk, 400)
        if self.done(it):
            env.sb.error("KEY_ZEROIZED case: the 8 KiB HMAC job finished before the zeroize")
        it.expect.status = tlm.ST_KEY_ZEROIZED
        tlm.expect_poisoned(it.expect, tlm.ST_KEY_ZEROIZED, tlm.KEY_STATUS_DETAIL)
        it.expect.dst_len = 0
        op = self.key_agent.zeroize(slot)
        await op.done.wait()
        await self.wait_until(lambda: self.done(it), 40_000)
        self.keys.zeroize(slot)
        await self.wait_key_regs("after the zeroize of a held slot")
        await self.run_items([self.job(rng, tlm.OP_KMAC, "cshake256", slot)])
        return await self.drain_log("KEY_ZEROIZED", first)

    async def key_ecc(self, rng, first):
        env = self.env
        slot = (2 % self.cfg.num_keys)
        # double-bit: KEY_ECC, slot invalid, one uncorrectable event, the log record
        await self.zeroize_key(slot)
        await self.inject(tlm.RAM_KEY, rng.randrange(64), rng.randrange(64, 72), dbl=True)
        await self.load_key(slot, rng.randbytes(64), tlm.POL_ALL)
        if await self.wait_fired("key store, double"):
            self.keys.flip(slot, double=True)
        await self.run_items([self.job(rng, tlm.OP_HMAC, "sha256", slot)])
        self.ras.count(tlm.RAM_KEY, uncorr=1)
        await self.check_key_regs("after KEY_ECC")
        await self.run_items([self.job(rng, tlm.OP_HMAC, "sha256", slot)])
        first = await self.drain_log("KEY_ECC", first)
        await self.check_counters("after KEY_ECC")
        # single-bit: corrected and counted per FETCH
        await self.inject(tlm.RAM_KEY, rng.randrange(72), 0, dbl=False)
        await self.load_key(slot, rng.randbytes(64), tlm.POL_ALL)
        if await self.wait_fired("key store, single"):
            self.keys.flip(slot, double=False)
        await self.run_items([self.job(rng, tlm.OP_KMAC, "cshake128", slot)])
        self.ras.count(tlm.RAM_KEY, corr=1)
        await self.check_counters("after a KMAC with a single-bit key word")
        await self.run_items([self.job(rng, tlm.OP_HMAC, "sha512", slot)])
        self.ras.count(tlm.RAM_KEY, corr=2)
        await self.check_counters("after an HMAC with a single-bit key word")
        if self.keys.corrected != self.ras.corr[tlm.RAM_KEY]:
            env.sb.error(f"model counted {self.keys.corrected} corrected key reads, the test "
                         f"{self.ras.corr[tlm.RAM_KEY]}")
        return await self.drain_log("single-bit key word", first)

    def flood(self, rng):
        """One-shot SHA3-512 jobs (a whole core each), more than one per core, so that no
        core-lane keeps a session context resident and the next part restores it from the
        store."""
        nq = self.cfg.num_queues
        return [self.mac_item(i % nq, tlm.OP_HASH, "sha3_512", 0, rng.randbytes(600),
                              name=f"flood{i}") for i in range(2 * self.cfg.num_cores + 1)]

    async def zeroize_between_parts(self, rng, first):
        """The FIRST part's context stays resident on its core-lane unless other jobs take the
        cores: both paths (resident, restored from the store) must fail a context whose key
        generation changed."""
        F, L = tlm.FLAG_FIRST, tlm.FLAG_LAST
        nk = self.cfg.num_keys
        cases = ((tlm.OP_HMAC, "sha256", 0, 0), (tlm.OP_KMAC, "cshake128", 1 % nk, 1))
        for op, alg, kslot, cslot in cases:
            key = self.random_key(rng)
            for reload, flood in ((True, False), (True, True), (False, False)):
                await self.load_key(kslot, key, tlm.POL_ALL)
                s = b"cust" if op == tlm.OP_KMAC else b""
                a = self.mac_item(0, op, alg, kslot, rng.randbytes(100), s=s, flags=F,
                                  ctx_slot=cslot, name="part_first")
                await self.run_items([a])
                await self.zeroize_key(kslot, via=rng.choice(("csr", "sideband")))
                if reload:
                    await self.load_key(kslot, key, tlm.POL_ALL)
                if flood:
                    await self.run_items(self.flood(rng))
                b = self.mac_item(0, op, alg, kslot, rng.randbytes(30), flags=0, ctx_slot=cslot,
                                  name="part_update")
                c = self.mac_item(0, op, alg, kslot, rng.randbytes(3), flags=L, ctx_slot=cslot,
                                  name="part_last")
                await self.run_items([b, c])
                want = tlm.ST_CTX_INVALID if reload else tlm.ST_KEY_EMPTY
                for it in (b, c):
                    if it.expect is not None and it.expect.status != want:
                        self.env.sb.error(f"zeroize between parts: the model predicts "
                                          f"{tlm.STATUS_NAME.get(it.expect.status)} for {it}, "
                                          f"{tlm.STATUS_NAME.get(want)} expected")
            first = await self.drain_log(f"zeroize between session parts ({alg})", first)
        return first

    async def slot_range(self, rng, first):
        env = self.env
        nk = self.cfg.num_keys
        resp = await self.keycsr.load(nk, rng.randbytes(8), tlm.POL_ALL, expect_ok=False)
        if resp != 2:
            env.sb.error(f"KEY_CTRL commit of slot {nk} (NUM_KEYS) answered {resp}, SLVERR "
                         f"expected")
        resp = await self.keycsr.zeroize(nk, expect_ok=False)
        if resp != 2:
            env.sb.error(f"KEY_ZEROIZE of slot {nk} answered {resp}, SLVERR expected")
        op = self.key_agent.load(nk, rng.randbytes(8), tlm.POL_ALL)
        await op.done.wait()
        if not op.taken:
            env.sb.error(f"sideband load of slot {nk} (NUM_KEYS) not taken (it is dropped)")
        await aclk_cycles(env.dut.aclk, 300)
        await self.check_key_regs(f"after operations on slot {nk}")
        await self.check_read_back_zero(f"after operations on slot {nk}")
        it = self.job(rng, tlm.OP_HMAC, "sha256", nk)
        await self.run_items([it])
        if it.expect is not None and it.expect.detail != 10:
            env.sb.error(f"key slot {nk}: model detail {it.expect.detail}, 10 expected")
        return await self.drain_log("slot range", first)
