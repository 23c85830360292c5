"""test_kmac: KMAC128 and KMAC256 (SP 800-185 section 4.3) and KMACXOF128/256 (the xof flag)
on every queue at once.

Every key slot is loaded (alternately over the CSRs and the sideband port) with keys of 0, 1,
16, 32, 63, 64 and random lengths up to 64 bytes. Customization strings S of 0 and 1 byte,
around the length where the bytepad prefix of N = "KMAC" and S spills into a second rate block
(rate - 12 .. rate - 8), one and two rate blocks and 300 bytes (Secure-boot: fewer); messages
of 0 bytes, within 9 bytes of a rate boundary and random up to 4 KiB; output lengths 0 (the
default 32 or 64 bytes), 1, 32, 64, the rate, one past it and several rate blocks (re-permuted
squeeze output). Every output is checked against the model, pycryptodome and, for a sample,
`openssl mac`; the destination guard bytes must stay. KMAC and KMACXOF of the same key,
message and length must differ (L is encoded), which the model and pycryptodome check for each
job. Then KEY_STATUS, KEY_PENDING and the KEY_DATA read-back."""

import random

import pyuvm

import hce_tlm as tlm
from hce_mac_base_test import KMAC_ALGS, HceMacBaseTest

KEY_LENS = (0, 1, 16, 32, 63, 64)


def s_lengths(rate, small):
    lens = [0, 1, rate - 12, rate - 10, rate - 9, rate - 8, rate, 2 * rate + 1, 300]
    return lens[::2] if small else lens


def out_lengths(rate):
    return [0, 1, 32, 64, rate, rate + 1, 3 * rate + 5]


@pyuvm.test()
class test_kmac(HceMacBaseTest):
    SEED = 3201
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
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q % 2 == 1))
        for k in range(nk):
            key = rng.randbytes(KEY_LENS[k] if k < len(KEY_LENS) else rng.randrange(65))
            await self.load_key(k, key, tlm.POL_KMAC128 | tlm.POL_KMAC256,
                                via="csr" if k % 2 == 0 else "sideband")
        items = []
        for alg in KMAC_ALGS:
            rate = tlm.BLOCK_BYTES[alg]
            outs = out_lengths(rate)
            msgs = [0, rate - 1, rate, rate + 1, 2 * rate - 9, rng.randrange(4097)]
            for i, slen in enumerate(s_lengths(rate, self.small)):
                for xof in (False, True):
                    n = msgs[(i + xof) % len(msgs)]
                    out_len = outs[(2 * i + xof) % len(outs)]
                    it = self.mac_item(rng.randrange(nq), tlm.OP_KMAC, alg, rng.randrange(nk),
                                       rng.randbytes(n), out_len, s=rng.randbytes(slen),
                                       xof=xof, name=f"kmac_{alg}_s{slen}_x{int(xof)}")
                    it.src_offset = rng.choice((0, rng.randrange(64)))
                    it.dst_offset = rng.choice((0, rng.randrange(64)))
                    items.append(it)
            # every output length once more, random S and message
            for out_len in outs:
                items.append(self.mac_item(rng.randrange(nq), tlm.OP_KMAC, alg,
                                           rng.randrange(nk), rng.randbytes(rng.randrange(600)),
                                           out_len, s=rng.randbytes(rng.randrange(20)),
                                           xof=rng.random() < 0.5, name=f"kmac_{alg}_o{out_len}"))
        # the same key, message, S and length as KMAC and as KMACXOF: different outputs
        msg, s = rng.randbytes(100), b"My Tagged Application"
        pair = [self.mac_item(0, tlm.OP_KMAC, "cshake256", 0, msg, 64, s=s, xof=x,
                              name=f"kmac_pair_{int(x)}") for x in (False, True)]
        items += pair
        rng.shuffle(items)
        await self.run_items(items)
        await self.wait_done()
        sb = env.sb
        ok = sb.status_count.get("OK", 0)
        if ok != len(items) or sb.checked_macs != len(items):
            sb.error(f"{ok} OK completions and {sb.checked_macs} MACs checked for "
                     f"{len(items)} KMAC jobs")
        outs = [it.expect.out_data for it in pair if it.expect is not None]
        if len(outs) == 2 and outs[0] == outs[1]:
            sb.error("KMAC256 and KMACXOF256 of the same input gave the same output")
        await self.check_key_regs("after the KMAC jobs")
        await self.check_read_back_zero("after the KMAC jobs")
