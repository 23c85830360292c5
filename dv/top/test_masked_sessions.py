"""test_masked_sessions: masked multi-part sessions (datacenter_rot_masked; the masking page,
Sessions, and the option's acceptance list: "a masked and an unmasked session of one slot
refusing each other").

The specification: the descriptor's masked flag is legal on every Keccak-family job, session
parts included (SHA-3, SHAKE, cSHAKE, KMAC, KMACXOF: FIRST, update, LAST and SQUEEZE parts); a
masked session saves and restores both state shares, the context's metadata marks it masked,
and a masked context restored by an unmasked descriptor, or an unmasked context restored by a
masked one, ends CTX_INVALID (detail: the context slot) with no output. Masked sessions are not
built in this release (the flag is DESC_INVALID on session parts), so this test fails until
they are; it is written whole to the specification.

The reference model does not carry the masked mark yet. The test extends its instance with the
specification's two rules (HceMaskedSessionRules): the flag is legal on Keccak-family session
parts, and a part that reads a context whose mark differs from its flag ends CTX_INVALID and
changes nothing in the slot (as every CTX_INVALID of a restore: the part restores nothing and
saves nothing, so the session goes on with a part of the right kind). Everything else (the
digests, the slot's bytes and squeeze position) is the model's, and the scoreboard checks every
output against hashlib / pycryptodome as well.

1. Sixteen masked hash sessions (SHA3-224..512, SHAKE128/256 with SQUEEZE parts, cSHAKE128/256
   with N and S), random chunks near rate boundaries, parts on one queue or spread over queues,
   interleaved with each other and with unmasked sessions of the same algorithms on other
   slots: every digest right.
2. Masked KMAC128, KMAC256 and KMACXOF sessions (with SQUEEZE parts) on keys loaded over both
   ports: every MAC right.
3. Refusals on one slot each: masked FIRST then unmasked update and LAST (both CTX_INVALID),
   then the masked LAST (the digest of the masked parts); the same the other way round; a
   masked SHAKE256 squeeze state read by an unmasked SQUEEZE (CTX_INVALID) and then by a
   masked one (the stream goes on); a masked KMAC session and an unmasked LAST; an unmasked
   KMACXOF session and a masked SQUEEZE. Each refusal has its error-log record."""

from __future__ import annotations

import copy
import random

import pyuvm

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_mac_base_test import HceMacBaseTest
from hce_seq_mac_session import HceSeqMacSession
from hce_seq_session import HceSeqSession, plan_session

MASKED_FLAG = 0x1   # HceDescriptor.flags_rsvd bit 0: descriptor byte 2 bit 6
HASH_ALGS = ("sha3_224", "sha3_256", "sha3_384", "sha3_512", "shake128", "shake256",
             "cshake128", "cshake256")
F, L, SQ = tlm.FLAG_FIRST, tlm.FLAG_LAST, tlm.FLAG_SQUEEZE


def set_masked(it: HceJobItem, on: bool = True) -> HceJobItem:
    if on:
        it.desc_overrides = dict(it.desc_overrides, flags_rsvd=MASKED_FLAG)
    return it


class HceMaskedSessionRules:
    """The specification's masked-session rules on one model instance (see the docstring)."""

    def __init__(self, model: tlm.HceTlm):
        self.model = model
        self.mark = {}      # context slot -> masked mark of the context it holds
        self.refused = []   # (queue, sq_idx) of the parts this rule refused
        self._checks = model.invalid_checks
        self._predict = model.predict
        model.invalid_checks = self.invalid_checks
        model.predict = self.predict

    def invalid_checks(self, d):
        fails = self._checks(d)
        alg = tlm.ALG_NAME.get(d.alg)
        if d.flags_rsvd == MASKED_FLAG and alg in tlm.KECCAK_ALGS and \
                d.op in (tlm.OP_HASH, tlm.OP_KMAC):
            fails = [f for f in fails if f[0] != self.model.DETAIL_RSVD_FLAGS]
        return fails

    def predict(self, q, sq_idx, d, mem_read):
        model = self.model
        kind = tlm.HceCtxStore.part_kind(d.flags)
        flag = bool(d.flags_rsvd & MASKED_FLAG)
        slot = d.ctx_slot
        reads_ctx = kind in ("update", "last", "squeeze")
        sl = model.ctx.slots[slot] if slot < len(model.ctx.slots) else None
        mismatch = reads_ctx and sl is not None and sl.valid and slot in self.mark and \
            self.mark[slot] != flag and model.validate(d) is None
        saved = copy.deepcopy(sl) if mismatch else None
        keys_saved = copy.deepcopy(model.keys.slots) if mismatch else None
        exp = self._predict(q, sq_idx, d, mem_read)
        if mismatch and exp.status == tlm.ST_OK:
            model.ctx.slots[slot] = saved
            model.keys.slots = keys_saved
            tlm.expect_poisoned(exp, tlm.ST_CTX_INVALID, slot)
            exp.dst_len = 0
            self.refused.append((q, sq_idx))
        elif kind == "first" and exp.status == tlm.ST_OK and \
                tlm.ALG_NAME.get(d.alg) in tlm.KECCAK_ALGS:
            self.mark[slot] = flag
        return exp


@pyuvm.test()
class test_masked_sessions(HceMacBaseTest):
    SEED = 6301
    MAX_CYCLES = 3_000_000
    STALL_CYCLES = 200_000

    async def main(self):
        env = self.env
        csr = env.csr
        sb = env.sb
        await self.require_mac(sessions=True)
        rng = random.Random(self.SEED)
        self.rng = rng
        if not self.cfg.masked_keccak:
            sb.error(f"{self.cfg.name} is not a masked Keccak build: run CFG=datacenter_rot_masked")
            return
        self.rules = HceMaskedSessionRules(env.model)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=5, cq_log2=5, irq_mode=(q % 2 == 0))
        await self.wait_cores_seeded()
        await csr.write(tlm.EREG_RESEED_PERMS, 3)
        self.first = 0
        await self.sessions()
        self.first = await self.drain_log("masked sessions", self.first)
        await self.refusals()
        self.first = await self.drain_log("masked and unmasked sessions refusing each other",
                                          self.first)

    def session_seq(self, name, alg, slot, parts, masked_on, op=tlm.OP_HASH, key_slot=0,
                    xof=False):
        env = self.env
        if op == tlm.OP_HASH:
            return HceSeqSession(name, env=env, alg=alg, slot=slot, parts=parts,
                                 rng=random.Random(self.rng.randrange(1 << 30)),
                                 on_item=lambda it: set_masked(it, masked_on))
        return HceSeqMacSession(name, op=op, key_slot=key_slot, xof=xof, env=env, alg=alg,
                                slot=slot, parts=parts,
                                rng=random.Random(self.rng.randrange(1 << 30)),
                                on_item=lambda it: set_masked(it, masked_on))

    async def sessions(self):
        rng = self.rng
        nq = self.cfg.num_queues
        queues = list(range(nq))
        seqs = []
        slot = 0
        for rep in range(2):
            for alg in HASH_ALGS:
                parts = plan_session(rng, alg, queues, spread=rep == 1, min_parts=2,
                                     max_parts=5, squeezes=2 if alg in tlm.XOF_ALGS else 0)
                seqs.append(self.session_seq(f"msess_{alg}_{rep}", alg, slot, parts, True))
                slot += 1
        for alg in ("sha3_256", "shake128", "cshake256"):
            parts = plan_session(rng, alg, queues, spread=True,
                                 squeezes=1 if alg in tlm.XOF_ALGS else 0)
            seqs.append(self.session_seq(f"plain_{alg}", alg, slot, parts, False))
            slot += 1
        # KMAC sessions on keys loaded over both ports
        nk = self.cfg.num_keys
        pol = tlm.POL_KMAC128 | tlm.POL_KMAC256
        for k, via in ((0, "csr"), (1 % nk, "sideband")):
            await self.load_key(k, rng.randbytes(rng.randint(1, 64)), pol, via=via)
        for i, (alg, xof) in enumerate((("cshake128", False), ("cshake256", False),
                                        ("cshake256", True), ("cshake128", True))):
            parts = plan_session(rng, "cshake256" if alg == "cshake256" else "cshake128",
                                 queues, spread=i % 2 == 1, squeezes=2 if xof else 0)
            for p in parts:
                p.n = b""
                if p.flags & SQ or (p.flags & L and xof):
                    p.out_len = rng.choice((1, 32, 200))
                elif p.flags & L:
                    p.out_len = rng.choice((0, 32, 64))
            seqs.append(self.session_seq(f"msess_kmac{i}", alg, slot, parts, True,
                                         op=tlm.OP_KMAC, key_slot=i % 2, xof=xof))
            slot += 1
        await self.run_seqs(seqs)
        await self.wait_done()
        for s in seqs:
            for it in s.items:
                if it.expect is not None and it.expect.status != tlm.ST_OK:
                    self.env.sb.error(f"{it.get_name()}: the model predicts "
                                      f"{tlm.STATUS_NAME.get(it.expect.status)} for a part of a "
                                      f"session whose parts all carry one mark, OK expected")
        self.logger.info("masked sessions: %d sessions, %d parts", len(seqs),
                         sum(len(s.items) for s in seqs))

    def part(self, q, alg, slot, flags, masked_on, msg=b"", out_len=0, op=tlm.OP_HASH,
             key_slot=0, xof=False, n=b"", s=b"", name="part"):
        it = HceJobItem(name)
        it.queue = q
        it.alg = alg
        it.msg = msg
        it.out_len = out_len
        it.n, it.s = n, s
        it.op = op
        it.key_slot = key_slot
        it.xof = xof
        it.session_flags = flags
        it.ctx_slot = slot
        return set_masked(it, masked_on)

    async def refusals(self):
        rng = self.rng
        sb = self.env.sb
        base = 40
        r = rng.randbytes
        cases = []
        # masked FIRST; unmasked update and LAST refused; masked LAST completes the session
        a = [self.part(0, "sha3_256", base, F, True, r(200), name="m_first"),
             self.part(0, "sha3_256", base, 0, False, r(50), name="m_first_plain_update"),
             self.part(0, "sha3_256", base, L, False, r(10), name="m_first_plain_last"),
             self.part(0, "sha3_256", base, L, True, r(77), name="m_first_masked_last")]
        cases += list(zip(a, (tlm.ST_OK, tlm.ST_CTX_INVALID, tlm.ST_CTX_INVALID, tlm.ST_OK)))
        # unmasked FIRST; masked update and LAST refused; unmasked LAST completes it
        b = [self.part(1, "cshake128", base + 1, F, False, r(300), n=b"N", s=b"custom",
                       name="p_first"),
             self.part(1, "cshake128", base + 1, 0, True, r(168), name="p_first_masked_update"),
             self.part(1, "cshake128", base + 1, L, True, b"", 64, name="p_first_masked_last"),
             self.part(1, "cshake128", base + 1, L, False, r(5), 64, name="p_first_plain_last")]
        cases += list(zip(b, (tlm.ST_OK, tlm.ST_CTX_INVALID, tlm.ST_CTX_INVALID, tlm.ST_OK)))
        # masked SHAKE256 squeeze state: unmasked SQUEEZE refused, masked SQUEEZE goes on
        c = [self.part(2, "shake256", base + 2, F | L, True, r(400), 100, name="m_shake_last"),
             self.part(2, "shake256", base + 2, SQ, False, b"", 50, name="m_shake_plain_sq"),
             self.part(2, "shake256", base + 2, SQ, True, b"", 150, name="m_shake_masked_sq")]
        # F | L with a context is a one-shot: the XOF squeeze state needs FIRST then LAST
        c[0].session_flags = F
        c.insert(1, self.part(2, "shake256", base + 2, L, True, r(20), 100,
                              name="m_shake_last2"))
        cases += list(zip(c, (tlm.ST_OK, tlm.ST_OK, tlm.ST_CTX_INVALID, tlm.ST_OK)))
        # KMAC: masked session, unmasked LAST refused, masked LAST right
        nk = self.cfg.num_keys
        ks = 2 % nk
        await self.load_key(ks, rng.randbytes(rng.randint(1, 64)),
                            tlm.POL_KMAC128 | tlm.POL_KMAC256, via="sideband")
        d = [self.part(3, "cshake256", base + 3, F, True, r(150), op=tlm.OP_KMAC, key_slot=ks,
                       s=b"kmac", name="m_kmac_first"),
             self.part(3, "cshake256", base + 3, L, False, r(30), 32, op=tlm.OP_KMAC,
                       key_slot=ks, name="m_kmac_plain_last"),
             self.part(3, "cshake256", base + 3, L, True, r(30), 32, op=tlm.OP_KMAC,
                       key_slot=ks, name="m_kmac_masked_last")]
        cases += list(zip(d, (tlm.ST_OK, tlm.ST_CTX_INVALID, tlm.ST_OK)))
        # KMACXOF: unmasked session, masked SQUEEZE refused, unmasked SQUEEZE goes on
        e = [self.part(4, "cshake128", base + 4, F, False, r(100), op=tlm.OP_KMAC, key_slot=ks,
                       xof=True, s=b"x", name="p_kxof_first"),
             self.part(4, "cshake128", base + 4, L, False, r(60), 40, op=tlm.OP_KMAC,
                       key_slot=ks, xof=True, name="p_kxof_last"),
             self.part(4, "cshake128", base + 4, SQ, True, b"", 40, op=tlm.OP_KMAC, key_slot=ks,
                       xof=True, name="p_kxof_masked_sq"),
             self.part(4, "cshake128", base + 4, SQ, False, b"", 90, op=tlm.OP_KMAC,
                       key_slot=ks, xof=True, name="p_kxof_plain_sq")]
        cases += list(zip(e, (tlm.ST_OK, tlm.ST_OK, tlm.ST_CTX_INVALID, tlm.ST_OK)))
        await self.run_items([it for it, _ in cases])
        for it, want in cases:
            if it.expect is None:
                sb.error(f"{it.get_name()}: not predicted")
            elif it.expect.status != want:
                sb.error(f"{it.get_name()}: predicted {tlm.STATUS_NAME.get(it.expect.status)}, "
                         f"{tlm.STATUS_NAME.get(want)} expected by the masked-session rule")
        self.logger.info("masked/unmasked refusals: %d parts refused CTX_INVALID",
                         len(self.rules.refused))
