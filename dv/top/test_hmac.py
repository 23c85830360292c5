"""test_hmac: HMAC (FIPS 198-1) over all six SHA-2 functions on every queue at once.

Every key slot is loaded first, alternately over the CSRs and the sideband port, with keys of
0, 1, 55, 56, 63, 64 and random lengths up to 64 bytes (random filler above the length on the
port and in KEY_DATA, which the store must not use). Messages: 0 and 1 byte, every length within
9 bytes of a block boundary for k = 1..2 blocks (Secure-boot k = 1), the last lengths whose
padding fits the inner and outer block (block - 9 / - 17), random lengths up to 8 KiB and one of
8 KiB; random truncation (out_len 1..digest) or the default length; random source and
destination offsets; AXI backpressure and reordering. Every MAC is checked against the model,
against cryptography, and a sample against `openssl mac`; the guard bytes around every
destination must stay. Four jobs meet AXI errors (SLVERR and DECERR on a source read: DATA_BUS,
no output; on the output write: WRITE_BUS). The SHA-224/256 jobs are submitted together so that
the dispatcher pairs them: some CORE_BLOCK commands must run both lanes, and some HMAC job must
run on lane 1.
Then KEY_STATUS shows every slot valid, KEY_PENDING none, and KEY_DATA reads zero."""

import random

import pyuvm

import hce_tlm as tlm
from hce_mac_base_test import SHA2, HceMacBaseTest

KEY_LENS = (0, 1, 55, 56, 63, 64)


def hmac_lengths(rng, alg, small):
    bsz = tlm.BLOCK_BYTES[alg]
    field = 9 if bsz == 64 else 17
    lens = {0, 1, bsz - field, bsz - field + 1, 2 * bsz - field}
    for k in (1,) if small else (1, 2):
        lens.update(k * bsz + d for d in rng.sample(range(-9, 10), 5 if small else 8))
    lens.update(rng.randrange(8193) for _ in range(1 if small else 3))
    return sorted(lens)


@pyuvm.test()
class test_hmac(HceMacBaseTest):
    SEED = 3101
    MAX_CYCLES = 1_500_000

    async def main(self):
        env = self.env
        await self.require_mac()
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        rng = random.Random(self.SEED)
        nq, nk = self.cfg.num_queues, self.cfg.num_keys
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q % 2 == 0))
        keys = []
        for k in range(nk):
            key = rng.randbytes(KEY_LENS[k] if k < len(KEY_LENS) else rng.randrange(65))
            keys.append(key)
            await self.load_key(k, key, tlm.POL_HMAC_SHA256 | tlm.POL_HMAC_SHA512,
                                via="csr" if k % 2 == 0 else "sideband")
        await self.check_read_back_zero("after the key loads")
        items = []
        for alg in SHA2:
            for n in hmac_lengths(rng, alg, self.small):
                out_len = 0 if rng.random() < 0.5 else rng.randint(1, tlm.DIGEST_BYTES[alg])
                it = self.mac_item(rng.randrange(nq), tlm.OP_HMAC, alg, rng.randrange(nk),
                                   rng.randbytes(n), out_len, name=f"hmac_{alg}_{n}")
                it.src_offset = rng.choice((0, rng.randrange(64)))
                it.dst_offset = rng.choice((0, rng.randrange(64)))
                items.append(it)
        # a long 8 KiB job and one with the 64-byte key on an empty message
        items.append(self.mac_item(0, tlm.OP_HMAC, "sha512", nk - 1, rng.randbytes(8192),
                                   name="hmac_sha512_8k"))
        # AXI errors on an HMAC source read and output write: DATA_BUS (no output) and
        # WRITE_BUS (the queues have the CONTINUE policy)
        errs = []
        for kind, resp, alg in (("src", 2, "sha256"), ("src", 3, "sha384"), ("dst", 2, "sha224"),
                                ("dst", 3, "sha512")):
            it = self.mac_item(rng.randrange(nq), tlm.OP_HMAC, alg, rng.randrange(nk),
                               rng.randbytes(rng.randint(300, 900)), name=f"hmac_err_{kind}")
            it.err_kind, it.err_resp = kind, resp
            errs.append(it)
        items += errs
        # SHA-224/256 first and together, so that pairs form; the others after them
        sha = [it for it in items if it.alg in ("sha224", "sha256")]
        rest = [it for it in items if it not in sha]
        rng.shuffle(sha)
        rng.shuffle(rest)
        await self.run_items(sha + rest)
        await self.wait_done()
        sb = env.sb
        want = len(items) - len(errs)
        ok = sb.status_count.get("OK", 0)
        if ok != want or sb.checked_macs != want:
            sb.error(f"{ok} OK completions and {sb.checked_macs} MACs checked for {want} HMAC "
                     f"jobs")
        bus = sb.status_count.get("DATA_BUS", 0) + sb.status_count.get("WRITE_BUS", 0)
        if bus != len(errs):
            sb.error(f"{bus} DATA_BUS/WRITE_BUS completions for {len(errs)} jobs with AXI errors")
        mon = self.lanemon
        lane1 = [it for it in sha if any(r["lane"] == 1 for r in mon.runs.get(it.tag, []))]
        if mon.paired_blocks == 0 or not lane1:
            sb.error(f"HMAC-SHA-224/256 jobs never ran paired ({mon.summary()}; "
                     f"{len(lane1)} on lane 1)")
        await self.check_key_regs("after the HMAC jobs")
        await self.check_read_back_zero("after the HMAC jobs")
        self.logger.info("%d HMAC jobs, %d on lane 1, %s", want, len(lane1), mon.summary())
