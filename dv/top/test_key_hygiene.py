"""test_key_hygiene: no key byte stays in a register after its use, and KEY_PENDING is seen.

Keys are loaded over the CSRs and the sideband port (64-byte keys of non-zero bytes), then
HMAC-SHA-256, HMAC-SHA-512 and KMAC256 jobs use them (the KMAC job with a 300-byte
customization string, so its key is fetched only once the string has been read). Once every job
has completed, white-box reads through the simulator (the probes of hce_top_public.vlt) check
that every register on the key path holds zero: the CSR staging register, the key-load
arbiter's sideband input register, the key-load FIFO's storage, the key store's parked-load
register and FETCH beat FIFOs, and each cluster's key beat buffer; while jobs run, a read in
the middle of a stream shows the probes do see key bytes (so a zero read is not a dead probe).

KEY_PENDING at the top level: eight sideband loads of one slot back to back keep it pending
for about eighty eclk cycles while KEY_PENDING is polled; at least one read shows the slot's
bit, and once the loads have landed KEY_PENDING is 0 and the slot holds the last key (a job on
it gives the right MAC). A zeroize of a slot that a running 8 KiB HMAC job holds, with a
zeroize of another slot behind it, ends with both slots empty, the job KEY_ZEROIZED (detail 0)
and nothing pending."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

import hce_tlm as tlm
from hce_mac_base_test import HceMacBaseTest
from hce_timing import aclk_cycles


def key_bytes(rng, n=64):
    return bytes(rng.randrange(1, 256) for _ in range(n))


@pyuvm.test()
class test_key_hygiene(HceMacBaseTest):
    SEED = 3701
    MAX_CYCLES = 1_000_000

    def probes(self):
        """(name, handle) of every key-carrying register."""
        dut = self.env.dut
        out = [("CSR staging register", dut.u_bus_top.u_csr.u_regs.key_data_q),
               ("sideband input register", dut.u_bus_top.u_key_load_arb.sb_reg_q),
               ("key-load FIFO", dut.u_cdc.u_key_fifo.mem_q),
               ("parked-load register", dut.u_eng_top.u_key_store.u_load.park_key_q)]
        for c in range(self.cfg.num_cores):
            out.append((f"beat FIFO {c}",
                        dut.u_eng_top.u_key_store.u_fetch.gen_stream[c].u_beat_fifo.mem_q))
            cl = dut.u_eng_top.gen_cluster[c].u_cluster.u_key
            out.append((f"cluster {c} beat buffer head", cl.bh_q))
            out.append((f"cluster {c} beat buffer skid", cl.bs_q))
        return out

    @staticmethod
    def value(h):
        try:
            return int(h.value)
        except (TypeError, ValueError):
            # an unpacked array: OR of its entries
            v = 0
            for i in range(len(h)):
                v |= int(h[i].value)
            return v

    async def main(self):
        env = self.env
        await self.require_mac()
        rng = random.Random(self.SEED)
        self.rng = rng
        nq, nk = self.cfg.num_queues, self.cfg.num_keys
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4)
        try:
            probes = self.probes()
        except AttributeError as e:
            env.sb.error(f"key probes missing from the build (hce_top_public.vlt): {e}")
            return
        slots = [0, 1 % nk, 2 % nk]
        await self.load_key(slots[0], key_bytes(rng), tlm.POL_ALL, via="csr")
        await self.load_key(slots[1], key_bytes(rng), tlm.POL_ALL, via="sideband")
        if nk > 2:
            await self.load_key(slots[2], key_bytes(rng), tlm.POL_ALL, via="sideband")
        items = [self.mac_item(0, tlm.OP_HMAC, "sha256", slots[0], rng.randbytes(200),
                               name="hmac256"),
                 self.mac_item(1 % nq, tlm.OP_HMAC, "sha512", slots[1], rng.randbytes(300),
                               name="hmac512"),
                 self.mac_item(2 % nq, tlm.OP_KMAC, "cshake256", slots[2], rng.randbytes(500),
                               s=rng.randbytes(300), name="kmac256_long_s")]
        # Sample the beat path while the jobs run: some read shows key bytes.
        seen = set()

        async def sampler():
            for _ in range(20_000):
                await RisingEdge(env.dut.eclk)
                for name, h in probes[4:]:
                    if self.value(h):
                        seen.add(name.split(" ")[0])
        smp = cocotb.start_soon(sampler())
        await self.run_items(items)
        smp.cancel()
        if not seen:
            env.sb.error("no key byte seen in the beat path while MAC jobs ran: the probes "
                         "read nothing")
        await aclk_cycles(env.dut.aclk, 200)
        await self.check_zero("after the MAC jobs", probes)
        await self.pending_burst(slots[0])
        await self.check_zero("after the load burst", probes)
        await self.zeroize_held(slots[0], slots[1])
        await self.check_zero("after the zeroizes", probes)
        await self.check_key_regs("at the end")
        await self.check_read_back_zero("at the end")

    async def check_zero(self, where, probes):
        for name, h in probes:
            v = self.value(h)
            if v:
                self.env.sb.error(f"{where}: key bits left in the {name}: 0x{v:x}")

    async def pending_burst(self, slot):
        """Eight sideband loads of one slot back to back; KEY_PENDING is polled meanwhile."""
        env = self.env
        keys = [key_bytes(self.rng, self.rng.randrange(1, 65)) for _ in range(8)]
        ops = [self.key_agent.load(slot, k, tlm.POL_ALL | tlm.POL_SIDEBAND) for k in keys]
        hits = 0
        polls = 0
        while not all(op.done.is_set() for op in ops) or polls < 4:
            pend = await self.keycsr.pending()
            polls += 1
            hits += (pend >> slot) & 1
            if polls > 200:
                break
        for _ in range(8):
            pend = await self.keycsr.pending()
            polls += 1
            hits += (pend >> slot) & 1
        for k in keys:
            self.keys.load(slot, k, tlm.POL_ALL | tlm.POL_SIDEBAND)
        await self.wait_key_regs("after the load burst")
        self.logger.info("INFO: KEY_PENDING of slot %d seen in %d of %d reads during a burst of "
                         "eight loads", slot, hits, polls)
        if not hits:
            env.sb.error(f"KEY_PENDING never showed slot {slot} during eight loads of it")
        await self.run_items([self.mac_item(0, tlm.OP_HMAC, "sha384", slot,
                                            self.rng.randbytes(90), name="after_burst")])

    async def zeroize_held(self, held, other):
        """A zeroize of a slot held by a running 8 KiB HMAC job, and one of another slot
        behind it."""
        env = self.env
        it = self.mac_item(0, tlm.OP_HMAC, "sha512", held, self.rng.randbytes(8192),
                           name="held_8k")
        await self.run_items([it], wait=False)
        if await self.wait_running(it) is None:
            return
        await aclk_cycles(env.dut.aclk, 300)
        tlm.expect_poisoned(it.expect, tlm.ST_KEY_ZEROIZED, tlm.KEY_STATUS_DETAIL)
        it.expect.dst_len = 0
        a = self.key_agent.zeroize(held)
        b = self.key_agent.zeroize(other)
        await a.done.wait()
        await b.done.wait()
        if not await self.wait_until(lambda: self.done(it), 60_000):
            env.sb.error(f"{it} did not complete after the zeroize of its slot")
        self.keys.zeroize(held)
        if other != held:
            self.keys.zeroize(other)
        await self.wait_key_regs("after the zeroizes of a held and a free slot")
