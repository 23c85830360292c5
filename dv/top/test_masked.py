"""test_masked: masked Keccak jobs through the top level (datacenter_rot_masked; the masking
page, "Entropy input and registers", and the option's acceptance list).

1. FEATURE has FEAT_MASKED; after the first seeds ENT_STATUS shows every core seeded.
2. Every Keccak-family mode with the descriptor's masked flag (SHA3-224..512, SHAKE128/256 with
   outputs beyond a rate block, cSHAKE128/256 with N and S, KMAC128/256 and KMACXOF with keys of
   1 to 64 bytes loaded over the CSRs and the sideband port), random lengths 0 to 8 KiB, the
   same job unmasked beside it; every output against the model (hashlib / pycryptodome), and
   each masked output equal to its unmasked twin. RESEED_PERMS = 2: reseeds in the middle of
   multi-block jobs.
3. A repeated seed word: ENT_REPEAT counts it and ERR_CAUSE bit 3 (ERR_CAUSE_ENTROPY) is set.
4. Entropy starvation: the entropy port stops; a masked job waits (ENT_STATUS waiting, ENT_WAITS
   grows), while SHA-256 jobs on the other queues complete; with ENT_TIMEOUT set the masked job
   ends ENTROPY_TIMEOUT with no output; entropy back, masked jobs complete again.
5. MASKED_ONLY (key policy bit 6): a KMAC job without the masked flag on such a slot ends
   KEY_POLICY with no output, the same job masked runs.
6. A zeroize racing a masked KMAC job: with the entropy port starved the job holds its key slot
   and waits for the PRNG; a zeroize of the slot ends it KEY_ZEROIZED with no output (the core
   drains the job's waiting permutation without randomness) and the slot is cleared.
7. The masked flag stays DESC_INVALID (detail 3) on SHA-2 jobs, on session parts and on HMAC
   (the flag is legal on one-shot Keccak-family HASH and KMAC jobs only in this release)."""

from __future__ import annotations

import random

import pyuvm

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_mac_base_test import HceMacBaseTest
from hce_seq_session import wait_completed
from hce_timing import aclk_cycles

HASH_ALGS = ("sha3_224", "sha3_256", "sha3_384", "sha3_512", "shake128", "shake256",
             "cshake128", "cshake256")
MASKED_FLAG = 0x1  # HceDescriptor.flags_rsvd bit 0: descriptor byte 2 bit 6


def masked(it: HceJobItem) -> HceJobItem:
    it.desc_overrides = dict(it.desc_overrides, flags_rsvd=MASKED_FLAG)
    return it


@pyuvm.test()
class test_masked(HceMacBaseTest):
    SEED = 6101
    MAX_CYCLES = 2_500_000
    STALL_CYCLES = 200_000

    def hash_item(self, q, alg, msg, out_len=0, n=b"", s=b"", name="hash"):
        it = HceJobItem(name)
        it.queue = q
        it.alg = alg
        it.msg = msg
        it.out_len = out_len
        it.n = n
        it.s = s
        return it

    async def main(self):
        env = self.env
        csr = env.csr
        sb = env.sb
        await self.require_mac()
        rng = random.Random(self.SEED)
        if not self.cfg.masked_keccak:
            sb.error(f"{self.cfg.name} is not a masked Keccak build: run CFG=datacenter_rot_masked")
            return
        feat = await csr.read(tlm.REG_FEATURE)
        if not (feat >> tlm.FEAT_MASKED) & 1:
            sb.error(f"FEATURE 0x{feat:08x}: FEAT_MASKED (bit {tlm.FEAT_MASKED}) clear")
        nq, nk, nc = self.cfg.num_queues, self.cfg.num_keys, self.cfg.num_cores
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=(q % 2 == 1))
        # 1. Every core seeded (the PRNGs ask for a seed from reset on).
        status = await self.wait_cores_seeded()
        self.logger.info("ENT_STATUS after start-up 0x%08x, %d entropy words taken", status,
                         env.entropy.taken)

        # 2. Masked and unmasked twins of every Keccak-family mode; reseed every 2 permutations.
        await csr.write(tlm.EREG_RESEED_PERMS, 2)
        keys = {}
        for k in range(nk):
            keys[k] = rng.randbytes((1, 8, 16, 31, 32, 33, 63, 64)[k % 8])
            await self.load_key(k, keys[k], tlm.POL_KMAC128 | tlm.POL_KMAC256,
                                via="csr" if k % 2 == 0 else "sideband")
        words0 = env.entropy.taken
        pairs = []
        for i, alg in enumerate(HASH_ALGS * 3):
            length = rng.choice((0, 1, tlm.BLOCK_BYTES[alg] - 1, tlm.BLOCK_BYTES[alg],
                                 rng.randrange(8193)))
            msg = rng.randbytes(length)
            out_len = rng.choice((0, 1, 200, 500)) if alg in tlm.XOF_ALGS else 0
            n = rng.randbytes(rng.randrange(12)) if alg.startswith("cshake") else b""
            s = rng.randbytes(rng.randrange(30)) if alg.startswith("cshake") else b""
            twin = [self.hash_item(rng.randrange(nq), alg, msg, out_len, n, s,
                                   name=f"{alg}_{i}_{m}") for m in ("masked", "plain")]
            masked(twin[0])
            pairs.append(twin)
        for i in range(12):
            alg = tlm.KMAC_ALGS[i % 2] if hasattr(tlm, "KMAC_ALGS") else \
                ("cshake128", "cshake256")[i % 2]
            slot = rng.randrange(nk)
            msg = rng.randbytes(rng.randrange(3000))
            s = rng.randbytes(rng.randrange(40))
            out_len = rng.choice((0, 32, 300))
            xof = i % 3 == 2
            twin = [self.mac_item(rng.randrange(nq), tlm.OP_KMAC, alg, slot, msg, out_len, s=s,
                                  xof=xof, name=f"kmac_{alg}_{i}_{m}")
                    for m in ("masked", "plain")]
            masked(twin[0])
            pairs.append(twin)
        items = [it for twin in pairs for it in twin]
        rng.shuffle(items)
        await self.run_items(items)
        await self.wait_done()
        for m, p in pairs:
            if m.expect is None or p.expect is None:
                continue
            if m.expect.status != tlm.ST_OK or p.expect.status != tlm.ST_OK:
                sb.error(f"{m.get_name()}: predicted {m.expect.status} / {p.expect.status}")
            if m.expect.out_data != p.expect.out_data:
                sb.error(f"{m.get_name()}: masked and unmasked predictions differ")
        ok = sb.status_count.get("OK", 0)
        if ok < len(items):
            sb.error(f"{ok} OK completions for {len(items)} masked and unmasked jobs")
        words = env.entropy.taken - words0
        self.logger.info("masked jobs: %d entropy words taken with RESEED_PERMS = 2", words)
        if words < 26 * 8:
            sb.error(f"only {words} entropy words taken by {len(pairs)} masked jobs with a "
                     f"reseed every 2 permutations")

        # 3. A repeated seed word.
        await csr.write(tlm.REG_ERR_CAUSE, 0xFF)
        await csr.write(tlm.EREG_ENT_REPEAT, 0)
        env.entropy.repeat_once()
        long_job = masked(self.hash_item(0, "shake256", rng.randbytes(4000), 64, name="rep"))
        await self.run_items([long_job])
        for _ in range(100):
            rep = await csr.read(tlm.EREG_ENT_REPEAT)
            if rep:
                break
            await aclk_cycles(env.dut.aclk, 100)
        cause = await csr.read(tlm.REG_ERR_CAUSE)
        if rep != 1:
            sb.error(f"ENT_REPEAT reads {rep} after one repeated seed word")
        if not (cause >> tlm.ERR_CAUSE_ENTROPY) & 1:
            sb.error(f"ERR_CAUSE 0x{cause:02x}: ERR_CAUSE_ENTROPY clear after a repeated word")
        await csr.write(tlm.REG_ERR_CAUSE, 0xFF)

        # 4. Starvation, then the time-out.
        await csr.write(tlm.EREG_RESEED_PERMS, 1)
        warm = [masked(self.hash_item(q, "sha3_256", rng.randbytes(300), name=f"warm{q}"))
                for q in range(nc)]
        await self.run_items(warm)
        env.entropy.starve = True
        await csr.write(tlm.EREG_ENT_WAITS, 0)
        starved = masked(self.hash_item(0, "shake128", rng.randbytes(500), 64, name="starved"))
        await self.run_items([starved], wait=False)
        others = [self.hash_item(1 + (i % (nq - 1)), "sha256", rng.randbytes(rng.randrange(2000)),
                                 name=f"beside{i}") for i in range(8)]
        await self.run_items(others)
        if env.sb.live.get((starved.queue, starved.sq_idx)) is not starved.expect:
            sb.error("the masked job completed while the entropy port was starved")
        status = await csr.read(tlm.EREG_ENT_STATUS)
        waits = await csr.read(tlm.EREG_ENT_WAITS)
        if not any((status >> (4 * c + 2)) & 1 for c in range(nc)):
            sb.error(f"ENT_STATUS 0x{status:08x}: no core waiting during starvation")
        if waits == 0:
            sb.error("ENT_WAITS is 0 during starvation")
        self.logger.info("starved: ENT_STATUS 0x%08x, ENT_WAITS %d", status, waits)
        tlm.expect_poisoned(starved.expect, tlm.ST_ENTROPY_TIMEOUT, 0)
        starved.expect.dst_len = 0
        await csr.write(tlm.EREG_ENT_TIMEOUT, 1000)
        await wait_completed(env, starved)
        cause = await csr.read(tlm.REG_ERR_CAUSE)
        if not (cause >> tlm.ERR_CAUSE_ENTROPY) & 1:
            sb.error(f"ERR_CAUSE 0x{cause:02x}: ERR_CAUSE_ENTROPY clear after a time-out")
        # 6. A zeroize racing a masked KMAC job that waits for entropy (no time-out now).
        await csr.write(tlm.EREG_ENT_TIMEOUT, 0)
        zslot = nk - 1
        racer = masked(self.mac_item(0, tlm.OP_KMAC, "cshake256", zslot, rng.randbytes(700), 64,
                                     s=b"race", name="masked_kmac_zeroize"))
        await self.run_items([racer], wait=False)
        await aclk_cycles(env.dut.aclk, 3000)
        if env.sb.live.get((racer.queue, racer.sq_idx)) is not racer.expect:
            sb.error("the masked KMAC job completed while the entropy port was starved")
        tlm.expect_poisoned(racer.expect, tlm.ST_KEY_ZEROIZED, tlm.KEY_STATUS_DETAIL)
        racer.expect.dst_len = 0
        await self.zeroize_key(zslot, via="csr")
        await wait_completed(env, racer)
        env.entropy.starve = False
        await csr.write(tlm.EREG_RESEED_PERMS, 0)
        after = [masked(self.hash_item(q % nq, alg, rng.randbytes(rng.randrange(1000)),
                                       name=f"after_{alg}"))
                 for q, alg in enumerate(("sha3_512", "shake256", "cshake128"))]
        await self.run_items(after)

        # 5. MASKED_ONLY.
        mslot = 0
        await self.load_key(mslot, rng.randbytes(32),
                            tlm.POL_KMAC256 | tlm.POL_KMAC128 | tlm.POL_MASKED_ONLY, via="csr")
        mo_plain = self.mac_item(1, tlm.OP_KMAC, "cshake256", mslot, rng.randbytes(100), 32,
                                 name="masked_only_plain")
        mo_masked = masked(self.mac_item(1, tlm.OP_KMAC, "cshake256", mslot, rng.randbytes(100),
                                         32, name="masked_only_masked"))
        await self.run_items([mo_plain, mo_masked])
        if mo_plain.expect is not None and mo_plain.expect.status != tlm.ST_KEY_POLICY:
            sb.error(f"MASKED_ONLY slot, unmasked KMAC: the model predicts "
                     f"{mo_plain.expect.status}, KEY_POLICY expected")
        if mo_masked.expect is not None and mo_masked.expect.status != tlm.ST_OK:
            sb.error(f"MASKED_ONLY slot, masked KMAC: the model predicts "
                     f"{mo_masked.expect.status}")

        # 7. Where the flag stays DESC_INVALID.
        bad = [masked(self.hash_item(0, "sha256", b"abc", name="masked_sha256")),
               masked(self.mac_item(0, tlm.OP_HMAC, "sha256", 0, b"abc", name="masked_hmac"))]
        part = masked(self.hash_item(0, "sha3_256", b"abc", name="masked_part"))
        part.session_flags = tlm.FLAG_FIRST
        bad.append(part)
        await self.run_items(bad)
        for it in bad:
            if it.expect is not None and it.expect.status != tlm.ST_DESC_INVALID:
                sb.error(f"{it.get_name()}: the model predicts {it.expect.status}")
        await self.wait_done()
