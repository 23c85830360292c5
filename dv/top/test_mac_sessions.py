"""test_mac_sessions: multi-part HMAC and KMAC sessions through the context store, interleaved
on every queue (Datacenter-RoT: 32 sessions on 32 context slots at once; Secure-boot: 8
sessions, the 4 slots each running two one after another).

Each session draws a key slot (HMAC-only, KMAC-only and shared slots; keys of 0..64 bytes
loaded over the CSRs and the sideband port before the sessions) and runs FIRST, updates and LAST
with random chunk sizes (zero, partial and whole blocks, within 9 bytes of a block or rate
boundary); HMAC over all six SHA-2 with random truncation, KMAC128/256 with S of 0..300 bytes
and random output lengths, KMACXOF sessions with SQUEEZE parts after the LAST. Half the
sessions keep their parts on one queue (submitted back to back: the engine runs them in SQ
order), the others spread their parts over random queues (a part submitted after the previous
part's completion). Every OK output is checked against the model, against cryptography or
pycryptodome over the whole message, and FIRST and update parts complete OK with no output.
REG_CTX_VALID matches the model afterwards.

Directed restore checks follow (CTX_INVALID, detail = slot, no output): an HMAC update that
names another key slot than its session, an HMAC update of a HASH session, a HASH update of an
HMAC session, an HMAC LAST with another SHA-2 than the session's and a KMAC update of a
KMACXOF session in its squeeze phase; each session goes on afterwards. Last, a KMAC update of a
cSHAKE128 HASH session (the same algorithm code, only the operation differs): CTX_INVALID."""

import random

import pyuvm

import hce_tlm as tlm
from hce_ctx_check import check_ctx_valid, check_error_log
from hce_mac_base_test import HceMacBaseTest
from hce_seq_mac_session import HceSeqMacSession
from hce_seq_session import plan_session


class _SlotChain:
    def __init__(self, seqs):
        self.seqs = seqs

    async def start(self, seqr):
        for s in self.seqs:
            await s.start(seqr)


@pyuvm.test()
class test_mac_sessions(HceMacBaseTest):
    SEED = 3301
    MAX_CYCLES = 1_500_000

    async def main(self):
        env = self.env
        await self.require_mac(sessions=True)
        mem = env.mem_agent.mem
        mem.set_latency(rd=(4, 40), wr=(4, 40))
        mem.set_backpressure(0.1, 0.1, 0.1, 0.1, 0.1)
        mem.reorder = True
        rng = random.Random(self.SEED)
        nq, nk, nctx = self.cfg.num_queues, self.cfg.num_keys, self.cfg.num_contexts
        queues = list(range(nq))
        for q in queues:
            await env.driver.setup_queue(q, sq_log2=4, cq_log2=4, irq_mode=(q % 2 == 0))
        # key slots: even HMAC-only, odd KMAC-only, and the last one for both
        pol = {}
        for k in range(nk):
            p = tlm.POL_HMAC_SHA256 | tlm.POL_HMAC_SHA512 if k % 2 == 0 else \
                tlm.POL_KMAC128 | tlm.POL_KMAC256
            if k == nk - 1:
                p = tlm.POL_ALL
            pol[k] = p
            await self.load_key(k, self.random_key(rng), p, via="csr" if k % 3 else "sideband")
        hmac_slots = [k for k in range(nk) if pol[k] & tlm.POL_HMAC_SHA256]
        kmac_slots = [k for k in range(nk) if pol[k] & tlm.POL_KMAC128]
        nsess = 8 if self.small else 32
        chains = {s: [] for s in range(min(nctx, nsess))}
        # every kind in the first ten sessions (Secure-boot's eight: both KMACXOF and the
        # main SHA-2 among them)
        kinds = [("hmac", "sha256"), ("kmacxof", "cshake256"), ("kmac", "cshake128"),
                 ("hmac", "sha512"), ("kmacxof", "cshake128"), ("hmac", "sha224"),
                 ("kmac", "cshake256"), ("hmac", "sha384"), ("hmac", "sha512_224"),
                 ("hmac", "sha512_256")]
        order = kinds * (nsess // len(kinds) + 1)
        rng.shuffle(order)
        order = kinds[:nsess] + order[:max(0, nsess - len(kinds))]
        self.seqs = []
        for i in range(nsess):
            kind, alg = order[i]
            slot = i % len(chains)
            spread = i % 2 == 1
            xof = kind == "kmacxof"
            parts = plan_session(rng, alg, queues, spread, max_blocks=2 if self.small else 3,
                                 squeezes=rng.randint(1, 2) if xof else 0)
            op = tlm.OP_HMAC if kind == "hmac" else tlm.OP_KMAC
            if op == tlm.OP_KMAC:
                # S of 0..300 bytes (plan_session draws N and S for cSHAKE: N is not used)
                parts[0].s = rng.randbytes(rng.choice((0, 1, 20, 160, 300)))
                if not xof:
                    parts = [p for p in parts if not p.flags & tlm.FLAG_SQUEEZE]
            key_slot = rng.choice(hmac_slots if op == tlm.OP_HMAC else kmac_slots)
            seq = HceSeqMacSession(f"s{i}_{kind}_{alg}_ctx{slot}", env=env, alg=alg, slot=slot,
                                   parts=parts, rng=random.Random(rng.randrange(1 << 30)),
                                   op=op, key_slot=key_slot, xof=xof)
            chains[slot].append(seq)
            self.seqs.append(seq)
        await self.run_seqs([_SlotChain(c) for c in chains.values()])
        await self.wait_done()
        nparts = sum(len(s.items) for s in self.seqs)
        sb = env.sb
        if sb.status_count.get("OK", 0) != nparts:
            sb.error(f"{sb.status_count.get('OK', 0)} OK completions for {nparts} session "
                     f"parts")
        self.logger.info("%d MAC sessions, %d parts, %d outputs checked", nsess, nparts,
                         sb.checked_macs)
        # KMAC (not XOF) LAST parts leave the slot in a state the specification does not fix:
        # start a fresh session on every slot before the valid-bit check
        for st in env.model.ctx.slots:
            st.unknown = False
        await check_ctx_valid(env, "after the sessions")
        await self.restore_checks(rng, hmac_slots, kmac_slots)
        await check_ctx_valid(env, "after the restore checks")
        await self.check_key_regs("at the end")

    async def restore_checks(self, rng, hmac_slots, kmac_slots):
        env = self.env
        F, L, SQ = tlm.FLAG_FIRST, tlm.FLAG_LAST, tlm.FLAG_SQUEEZE
        nctx = self.cfg.num_contexts
        errs_before = len(env.sb.error_completions)
        ka = hmac_slots[0]
        kb = hmac_slots[-1] if hmac_slots[-1] != ka else None
        km = kmac_slots[0]
        a, b, c = 0, 1 % nctx, 2 % nctx
        hm = lambda fl, n, ks=ka, alg="sha256", out=0: self.mac_item(   # noqa: E731
            0, tlm.OP_HMAC, alg, ks, rng.randbytes(n), out, flags=fl, ctx_slot=a,
            name=f"dir_hmac_{fl}")
        items = [hm(F, 70)]
        want = 0
        if kb is not None:
            items.append(hm(0, 10, ks=kb))        # another key slot: CTX_INVALID
            want += 1
        items.append(hm(L, 5, alg="sha224"))      # another algorithm: CTX_INVALID
        want += 1
        hash_upd = self.mac_item(0, tlm.OP_HASH, "sha256", 0, rng.randbytes(9), flags=0,
                                 ctx_slot=a, name="dir_hash_upd")
        items.append(hash_upd)                    # HASH update of an HMAC session
        want += 1
        items.append(hm(L, 3, out=16))            # the session goes on: OK
        await self.run_items(items)
        # an HMAC update of a HASH session
        hash_first = self.mac_item(0, tlm.OP_HASH, "sha512", 0, rng.randbytes(200), flags=F,
                                   ctx_slot=b, name="dir_hash_first")
        upd = self.mac_item(0, tlm.OP_HMAC, "sha512", ka, rng.randbytes(4), flags=0,
                            ctx_slot=b, name="dir_hmac_on_hash")
        want += 1
        # a KMAC update of a KMACXOF session in its squeeze phase
        km_items = [self.mac_item(0, tlm.OP_KMAC, "cshake128", km, rng.randbytes(30), flags=f,
                                  s=s, xof=True, out_len=o, ctx_slot=c, name=f"dir_kmac_{f}")
                    for f, s, o in ((F, b"S", 0), (L, b"", 50), (0, b"", 0), (SQ, b"", 20))]
        want += 1
        # a KMAC update of a cSHAKE128 HASH session: the same algorithm code, only the
        # operation differs
        d = 3 % nctx
        cs_first = self.mac_item(0, tlm.OP_HASH, "cshake128", 0, rng.randbytes(40), flags=F,
                                 ctx_slot=d, name="dir_cshake_first")
        cs_first.n, cs_first.s = b"", b"S"
        km_on_cs = self.mac_item(0, tlm.OP_KMAC, "cshake128", km, rng.randbytes(6), flags=0,
                                 ctx_slot=d, name="dir_kmac_on_cshake")
        want += 1
        await self.run_items([hash_first, upd] + km_items + [cs_first, km_on_cs])
        errs = env.sb.error_completions[errs_before:]
        got = sum(1 for _, cpl in errs if cpl.status == tlm.ST_CTX_INVALID)
        if got != want or len(errs) != want:
            env.sb.error(f"restore checks: {got} CTX_INVALID of {len(errs)} error completions, "
                         f"{want} expected")
        await check_error_log(env, env.sb.error_completions, "MAC restore checks")
