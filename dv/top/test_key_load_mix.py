"""test_key_load_mix: sideband and CSR key loads and zeroizes interleaved with HMAC and KMAC
traffic on every queue.

The key slots are split into two groups. In each round MAC jobs (HMAC over the six SHA-2, KMAC
and KMACXOF, random keys, messages, S and lengths) run on every queue against one group, while
the other group is rewritten: the CSR block (KEY_DATA and KEY_CTRL commits, KEY_ZEROIZE) and the
sideband port work at the same time, each on its own slots, several operations per slot back to
back (loads with new keys, lengths and policies, zeroizes), so the key-load arbiter takes both
sources interleaved and each source's operations must reach the store in its own order. Once the
operations have landed (KEY_STATUS and KEY_PENDING against the model), the groups swap: the next
round's jobs run on the rewritten slots and show through their MACs, KEY_EMPTY and KEY_POLICY
statuses that every slot holds the last operation of its source (key bytes at and above the
length never used). Traffic jobs never use a slot being rewritten, so every job is predicted
exactly. At the end KEY_DATA reads zero."""

import random

import cocotb
import pyuvm

import hce_tlm as tlm
from hce_mac_base_test import KMAC_ALGS, SHA2, HceMacBaseTest
from hce_timing import aclk_cycles

POLICIES = (tlm.POL_ALL, tlm.POL_ALL, tlm.POL_HMAC_SHA256 | tlm.POL_HMAC_SHA512,
            tlm.POL_KMAC128 | tlm.POL_KMAC256, tlm.POL_HMAC_SHA256 | tlm.POL_KMAC256)


@pyuvm.test()
class test_key_load_mix(HceMacBaseTest):
    SEED = 3601
    MAX_CYCLES = 1_500_000

    async def main(self):
        env = self.env
        await self.require_mac()
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 30), wr=(4, 30))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        rng = random.Random(self.SEED)
        self.rng = rng
        nq, nk = self.cfg.num_queues, self.cfg.num_keys
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q % 2 == 0))
        groups = ([k for k in range(nk) if k % 2 == 0], [k for k in range(nk) if k % 2 == 1])
        for k in range(nk):
            await self.load_key(k, self.random_key(rng), tlm.POL_ALL,
                                via="csr" if k % 2 else "sideband")
        rounds = 3 if self.small else 4
        jobs_per_round = 10 if self.small else 24
        self.ops_done = 0
        self.first = 0
        for r in range(rounds):
            use, rewrite = groups[r % 2], groups[(r + 1) % 2]
            items = [self.job(rng, rng.randrange(nq), rng.choice(use))
                     for _ in range(jobs_per_round)]
            traffic = cocotb.start_soon(self.run_items(items))
            await self.rewrite(rewrite)
            await traffic
            await self.wait_key_regs(f"round {r}: after the rewrite")
            self.first = await self.drain_log(f"round {r}", self.first)
        # a last round on the group rewritten last
        items = [self.job(rng, rng.randrange(nq), rng.choice(groups[rounds % 2]))
                 for _ in range(jobs_per_round)]
        await self.run_items(items)
        await self.wait_done()
        sb = env.sb
        self.logger.info("%d key operations, %d jobs: %s", self.ops_done, sb.completions,
                         dict(sb.status_count))
        if not sb.status_count.get("OK"):
            sb.error("no MAC job completed OK")
        self.first = await self.drain_log("last round", self.first)
        await self.check_key_regs("at the end")
        await self.check_read_back_zero("at the end")

    def job(self, rng, q, slot):
        kind = rng.random()
        if kind < 0.5:
            alg = rng.choice(SHA2)
            out_len = rng.choice((0, rng.randint(1, tlm.DIGEST_BYTES[alg])))
            return self.mac_item(q, tlm.OP_HMAC, alg, slot, rng.randbytes(rng.randrange(700)),
                                 out_len, name=f"mix_hmac_{alg}")
        alg = rng.choice(KMAC_ALGS)
        return self.mac_item(q, tlm.OP_KMAC, alg, slot, rng.randbytes(rng.randrange(700)),
                             rng.choice((0, 1, 48, 200)), s=rng.randbytes(rng.randrange(40)),
                             xof=rng.random() < 0.3, name=f"mix_kmac_{alg}")

    def plan(self, slots):
        """Per slot two to four operations: (slot, kind, key, policy); the last one stays.
        The last is a load with every policy bit in most cases (a restricted policy or a
        zeroize otherwise), so that a round's error completions fit the 16-record error log."""
        ops = []
        for k in slots:
            n = self.rng.randint(2, 4)
            for i in range(n):
                r = self.rng.random()
                if i == n - 1:
                    if r < 0.1:
                        ops.append((k, "zeroize", b"", 0))
                    else:
                        pol = tlm.POL_ALL if r < 0.8 else self.rng.choice(POLICIES)
                        ops.append((k, "load", self.random_key(self.rng), pol))
                elif r < 0.25:
                    ops.append((k, "zeroize", b"", 0))
                else:
                    ops.append((k, "load", self.random_key(self.rng),
                                self.rng.choice(POLICIES)))
        # interleave the slots, each slot's operations kept in order
        out = []
        pending = {k: [op for op in ops if op[0] == k] for k in slots}
        while any(pending.values()):
            k = self.rng.choice([k for k, v in pending.items() if v])
            out.append(pending[k].pop(0))
        return out

    async def run_csr(self, ops):
        for k, kind, key, pol in ops:
            if kind == "load":
                await self.keycsr.load(k, key, pol)
            else:
                await self.keycsr.zeroize(k)
            await aclk_cycles(self.env.dut.aclk, self.rng.choice((0, 1, 20, 100)) + 1)

    async def run_sideband(self, ops):
        for k, kind, key, pol in ops:
            op = self.key_agent.zeroize(k) if kind == "zeroize" else \
                self.key_agent.load(k, key, pol | tlm.POL_SIDEBAND)
            await op.done.wait()
            if self.rng.random() < 0.5:
                await aclk_cycles(self.env.dut.aclk, self.rng.choice((1, 5, 40)))

    async def rewrite(self, slots):
        """CSR operations on half of the slots and sideband operations on the other half at
        the same time; then the model takes each source's operations in its order."""
        csr_slots = slots[0::2]
        sb_slots = slots[1::2] or slots[0::2]
        if sb_slots == csr_slots:
            # one slot in the group (Secure-boot): both sources take turns on it
            csr_ops = self.plan(csr_slots)
            sb_ops = [(k, kind, key or self.rng.randbytes(1), pol)
                      for k, kind, key, pol in self.plan(sb_slots)]
            await self.run_csr(csr_ops)
            await aclk_cycles(self.env.dut.aclk, 300)
            await self.run_sideband(sb_ops)
        else:
            csr_ops = self.plan(csr_slots)
            # the sideband port carries keys of 1..64 bytes
            sb_ops = [(k, kind, key or self.rng.randbytes(1),
                       pol | (tlm.POL_SIDEBAND if kind == "load" else 0))
                      for k, kind, key, pol in self.plan(sb_slots)]
            t = cocotb.start_soon(self.run_csr(csr_ops))
            await self.run_sideband(sb_ops)
            await t
        for k, kind, key, pol in csr_ops + [(k, kind, key, pol | tlm.POL_SIDEBAND
                                              if kind == "load" else pol)
                                             for k, kind, key, pol in sb_ops]:
            if kind == "load":
                self.keys.load(k, key, pol)
            else:
                self.keys.zeroize(k)
            self.ops_done += 1
        await aclk_cycles(self.env.dut.aclk, 300)
