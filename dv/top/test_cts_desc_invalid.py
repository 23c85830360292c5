"""test_cts_desc_invalid: the CHAIN and TREE decode rules of the contract (unit interfaces,
"Chain, tree, key and MAC channels": Descriptor rules), one failing rule per descriptor.

Each descriptor starts from a valid CHAIN or TREE job and breaks one rule: CHAIN steps 0,
counter width 0 and 5, a counter (either offset) or the feedback past the template, fb_len 0 or
beyond the digest, a template of 0 bytes or one byte beyond one block with its padding (SHA-256,
SHA-512, SHAKE256), aux_len1 or src_len not 0, reserved parameter bytes, out_len beyond the
digest (detail 11); TREE leaf count 0 and 4097, node_len 0 or beyond the digest, src_len not
leaf_count * node_len, children, height or index past the template, a template beyond two
SHA-2 blocks with the padding or one rate block, out_len neither 0 nor node_len, aux_len1 not 0,
an unaligned scratch address or one at 2^48, the reserved byte; flags not one-shot (detail 8),
a context slot at NUM_CONTEXTS (detail 9) and cSHAKE (detail 7). Parameter rules report detail
14 (the queue manager's table). Every record is DESC_INVALID with its detail, raises the CQ
interrupt, reads neither the template nor the leaves and writes nothing; a valid CHAIN and a
valid TREE job at the end complete OK."""

import random

import pyuvm

import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_ctx_check import check_error_log
from hce_cts_items import chain_item, midstate_item, require_cts, tree_item
from hce_seq_jobs import HceSeqJobs
from hce_seq_session import wait_completed

P = tlm.HceTlm.DETAIL_OP_PARAMS
C = tlm.HceChainParams
T = tlm.HceTreeParams


def _chain_cases():
    """(name, alg, template bytes, params changes, descriptor changes, detail)."""
    ok = {}
    return [
        ("steps 0", "sha256", 40, {"steps": 0}, ok, P),
        ("width 0", "sha256", 40, {"ctr_width": 0}, ok, P),
        ("width 5", "sha512", 40, {"ctr_width": 5}, ok, P),
        ("counter 0 past", "sha256", 40, {"ctr_off0": 37, "ctr_width": 4}, ok, P),
        ("counter 1 past", "shake256", 40, {"ctr_off1": 39, "ctr_width": 2}, ok, P),
        ("feedback past", "sha256", 40, {"fb_off": 9, "fb_len": 32}, ok, P),
        ("fb_len 0", "sha256", 40, {"fb_len": 0}, ok, P),
        ("fb_len 33", "sha256", 40, {"fb_off": 0, "fb_len": 33}, ok, P),
        ("fb_len 65", "shake256", 100, {"fb_off": 0, "fb_len": 65}, ok, P),
        ("template 56", "sha256", 56, {}, ok, P),
        ("template 112", "sha512", 112, {}, ok, P),
        ("template 136", "shake256", 136, {}, ok, P),
        ("template 0", "sha256", 0, {"ctr_off0": 0, "ctr_width": 1, "fb_off": 0, "fb_len": 1},
         {"aux_len0": 0}, P),
        ("aux_len1", "sha256", 40, {}, {"aux_len1": 4}, P),
        ("src_len", "sha256", 40, {}, {"src_len": 64}, P),
        ("reserved 54", "sha256", 40, {"rsvd": 1}, ok, P),
        ("reserved 60", "sha256", 40, {"rsvd_hi": 0x100}, ok, P),
        ("out_len 33", "sha256", 40, {}, {"out_len": 33}, 11),
        ("not one-shot", "sha256", 40, {}, {"flags": tlm.FLAG_FIRST}, 8),
        ("cshake", "cshake128", 40, {}, ok, 7),
    ]


def _tree_cases():
    ok = {}
    return [
        ("leaves 0", "sha256", 69, {"leaf_count": 0}, {"src_len": 0}, P),
        ("leaves 4097", "sha256", 69, {"leaf_count": 4097}, {"src_len": 4097 * 32}, P),
        ("node_len 0", "sha256", 69, {"node_len": 0}, {"src_len": 0}, P),
        ("node_len 33", "sha256", 69, {"node_len": 33}, {"src_len": 8 * 33, "out_len": 0}, P),
        ("node_len 65", "shake256", 135, {"node_len": 65, "height_off": 0xFF,
                                          "index_off": 0xFF}, {"src_len": 8 * 65}, P),
        ("src_len", "sha256", 69, {}, {"src_len": 8 * 32 - 1}, P),
        ("children past", "sha256", 69, {"child_off": 6}, ok, P),
        ("height past", "sha512", 69, {"height_off": 69}, ok, P),
        ("index past", "sha256", 69, {"index_off": 66}, ok, P),
        ("template 120", "sha256", 120, {}, ok, P),
        ("template 240", "sha512", 240, {}, ok, P),
        ("template 136", "shake256", 136, {}, ok, P),
        ("out_len 16", "sha256", 69, {}, {"out_len": 16}, P),
        ("aux_len1", "sha256", 69, {}, {"aux_len1": 1}, P),
        ("scratch unaligned", "sha256", 69, {"scratch_addr": 0x1020}, ok, P),
        ("scratch 2^48", "sha256", 69, {"scratch_addr": 1 << 48}, ok, P),
        ("reserved 50", "sha256", 69, {"rsvd": 1}, ok, P),
        ("not one-shot", "sha256", 69, {}, {"flags": tlm.FLAG_LAST}, 8),
        ("context slot", "sha256", 69, {}, {"ctx_slot": None}, 9),
        ("cshake", "cshake256", 69, {}, ok, 7),
    ]


@pyuvm.test()
class test_cts_desc_invalid(HceBaseTest):
    SEED = 8801
    MAX_CYCLES = 400_000

    async def body(self):
        env = self.env
        sb = env.sb
        await require_cts(env, tlm.OP_CHAIN)
        await require_cts(env, tlm.OP_TREE)
        rng = random.Random(self.SEED)
        q = 0
        await env.driver.setup_queue(q, sq_log2=6, cq_log2=6)
        self.bad = []
        env.mem_agent.mem.read_callbacks.append(self._on_read)
        items = []
        for name, alg, tl, pch, dch, detail in _chain_cases():
            cp = C(steps=3, ctr_off0=0, ctr_off1=0xFF, ctr_width=4, fb_off=4, fb_len=32)
            for k, v in pch.items():
                setattr(cp, k, v)
            it = chain_item(q, alg, 0, rng.randbytes(tl), cp, 0, rng)
            items.append(self._mark(it, name, dch, detail))
        for name, alg, tl, pch, dch, detail in _tree_cases():
            tp = T(leaf_count=8, child_off=0, height_off=64, index_off=65, node_len=32,
                   scratch_addr=0)
            for k, v in pch.items():
                setattr(tp, k, v)
            n_bytes = dch.get("src_len", tp.leaf_count * tp.node_len)
            it = tree_item(env, q, alg, 0, rng.randbytes(tl), rng.randbytes(max(n_bytes, 0)),
                           tp, rng=rng)
            if "scratch_addr" in pch:
                it.desc_overrides["params"] = tp.pack()
            items.append(self._mark(it, name, dch, detail))
        # a valid midstate and one valid CHAIN and TREE job after the invalid ones
        items.append(midstate_item(q, "sha256", 0, rng.randbytes(64), rng))
        cp = C(steps=3, ctr_off0=0, ctr_off1=0xFF, ctr_width=4, fb_off=4, fb_len=32)
        items.append(chain_item(q, "sha256", 0, rng.randbytes(40), cp, 0, rng))
        tp = T(leaf_count=8, child_off=0, height_off=64, index_off=65, node_len=32)
        items.append(tree_item(env, q, "sha256", 0, rng.randbytes(69), rng.randbytes(256), tp,
                               rng=rng))
        await self.run_seqs([HceSeqJobs("cts_invalid", items=items, rng=rng)])
        for it in items:
            await wait_completed(env, it)
        await self.wait_done()
        for it in self.bad:
            exp = it.expect
            if exp.status != tlm.ST_DESC_INVALID or exp.detail != it.cts_detail:
                sb.error(f"{it.cts_case}: the model predicts {tlm.STATUS_NAME.get(exp.status)} "
                         f"detail {exp.detail}, DESC_INVALID detail {it.cts_detail} expected "
                         f"(test plan)")
        await check_error_log(env, list(sb.error_completions), "CHAIN/TREE DESC_INVALID")

    def _mark(self, it, name, dch, detail):
        for k, v in dch.items():
            if k == "ctx_slot":
                it.ctx_slot = self.cfg.num_contexts
            elif k == "flags":
                it.session_flags = v
            elif k == "out_len" and it.desc_overrides.get("op") == tlm.OP_TREE:
                it.desc_overrides["out_len"] = v
            elif k == "out_len":
                it.out_len = v
            elif k in ("src_len", "aux_len0", "aux_len1"):
                it.desc_overrides[k] = v
        it.cts_case = name
        it.cts_detail = detail
        it.irq = False
        self.bad.append(it)
        return it

    def _on_read(self, rid, addr, beats, cycle):
        """A DESC_INVALID job issues no read: neither its template nor its leaves."""
        if (rid >> 4) == 1:
            return
        nbytes = beats * self.cfg.beat_bytes
        for it in self.bad:
            exp = it.expect
            if exp is None or exp.desc is None:
                continue
            d = exp.desc
            for lo, ln in ((d.aux_addr, d.aux_len0), (d.src_addr, d.src_len)):
                if ln and lo < addr + nbytes and addr < lo + ln:
                    self.env.sb.error(f"{it.cts_case}: read at 0x{addr:x} of a DESC_INVALID "
                                      f"job's buffer")
