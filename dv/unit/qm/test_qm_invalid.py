"""hce_qm descriptor validation: one directed descriptor per DESC_INVALID detail code and one
per CHAIN and TREE rule of the specification (each breaking that rule alone, beside accepted
descriptors at the bounds of every rule), then
random descriptors (half valid, half with one or two random mutations) on every queue; each
leaves as a job exactly when the specification's rules accept it, else as a DESC_INVALID direct
completion with the detail code of the first failing check."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


def directed_cases(tb):
    base = {"op": m.OP_HASH, "alg": 1, "flags": m.F_FIRST | m.F_LAST, "tag": 0x5A5A}
    chain = dict(base, op=m.OP_CHAIN, aux_len0=55, params=chain_p())
    rules = [dict(chain, **ov) for ov in chain_bad_cases()] + \
        [tree_case(**ov) for ov in tree_bad_cases()]
    accepted = [
        chain,
        dict(chain, alg=3, aux_len0=111, params=chain_p(ctr_off0=107, fb_off=47, fb_len=64)),
        dict(chain, alg=13, aux_len0=135, params=chain_p(ctr_off0=131, fb_off=71, fb_len=64)),
        tree_case(),
        tree_case(height_off=0xFF, index_off=0xFF, out_len=32),
        tree_case(alg=9, aux_len0=135, child_off=71),
        tree_case(leaf_count=1, node_len=1, child_off=0, aux_len0=6, height_off=2, index_off=2),
        dict(base, op=m.OP_KMAC, alg=14, key_slot=0, aux_len1=100),
    ]
    cases = [
        dict(base, rsvd0=1),
        dict(base, rsvd1=0x8000),
        dict(base, flags_rsvd=2),
        dict(base, alg_rsvd=8),
        dict(base, op=6),
        dict(base, alg=6),
        dict(base, op=m.OP_HMAC, alg=9),
        dict(base, op=m.OP_KMAC, alg=13),
        dict(base, op=m.OP_CHAIN, alg=14, params=m.pack(m.CHAIN, {"steps": 1, "ctr_width": 1})),
        dict(base, flags=m.F_FIRST | m.F_LAST | m.F_XOF),
        dict(base, alg=12, flags=m.F_FIRST | m.F_SQUEEZE),
        dict(base, flags=m.F_LAST | m.F_SQUEEZE),
        dict(base, op=m.OP_TREE, alg=1, flags=m.F_FIRST,
             params=m.pack(m.TREE, {"leaf_count": 2})),
        dict(base, flags=m.F_FIRST, ctx_slot=tb.ncx),
        dict(base, op=m.OP_HMAC, key_slot=tb.nkeys),
        dict(base, op=m.OP_KMAC, alg=14, key_slot=255),
        dict(base, out_len=33),
        dict(base, alg=3, out_len=65),
        dict(base, src_addr=1 << 48),
        dict(base, aux_addr=1 << 63),
        dict(base, params=1),
        dict(base, op=m.OP_CHAIN, params=m.pack(m.CHAIN, {"steps": 0, "ctr_width": 1})),
        dict(base, op=m.OP_CHAIN, params=m.pack(m.CHAIN, {"steps": 3, "ctr_width": 5})),
        dict(base, op=m.OP_TREE, params=m.pack(m.TREE, {"leaf_count": 4097})),
        dict(base, op=m.OP_TREE, params=m.pack(m.TREE, {"leaf_count": 7, "rsvd": 1})),
        dict(base, op=m.OP_TREE, params=m.pack(m.TREE, {"leaf_count": 7,
                                                        "scratch_addr": 1 << 50})),
        # CHAIN and TREE rules (QM_DET_PARAMS) and KMAC aux_len0 (QM_DET_AUX_LEN)
        *rules,
        dict(base, op=m.OP_KMAC, alg=14, key_slot=0, aux_len0=1),
        # accepted corner cases
        *accepted,
        dict(base, alg=12, out_len=0xFFFF_FFFF),
        dict(base, op=m.OP_KMAC, alg=15, out_len=1000, flags=m.F_FIRST | m.F_LAST | m.F_XOF),
        dict(base, op=m.OP_KMAC, alg=15, flags=m.F_SQUEEZE | m.F_XOF, ctx_slot=tb.ncx - 1),
        dict(base, alg=13, flags=m.F_SQUEEZE | m.F_LAST, ctx_slot=0),
        dict(base, out_len=32, src_addr=(1 << 48) - 1),
    ]
    codes = {m.expected(c, tb.ncx, tb.nkeys)[1] for c in cases}
    assert codes == set(range(16)), f"directed cases miss codes {set(range(16)) - codes}"
    for c in rules:
        assert m.expected(c, tb.ncx, tb.nkeys) == (m.ST_DESC_INVALID, m.DET_PARAMS), c
    for c in accepted:
        assert m.expected(c, tb.ncx, tb.nkeys) == (m.ST_OK, 0), c
    return cases


def chain_p(**ov):
    """CHAIN parameters at their bounds for SHA-256 with a 55-byte template."""
    p = dict(steps=255, ctr_width=4, ctr_off0=51, ctr_off1=0xFF, fb_off=23, fb_len=32,
             ctr_start=7)
    p.update(ov)
    return m.pack(m.CHAIN, p)


def chain_bad_cases():
    """One CHAIN rule broken each (descriptor field or parameter overrides)."""
    return [dict(aux_len0=56, params=chain_p(ctr_off0=0, fb_off=0)),
            dict(aux_len0=0, params=chain_p(ctr_width=1, ctr_off0=0, fb_off=0, fb_len=1)),
            dict(params=chain_p(ctr_off0=52)),
            dict(params=chain_p(ctr_off1=52)),
            dict(params=chain_p(fb_len=33, fb_off=0)),
            dict(params=chain_p(fb_len=0)),
            dict(params=chain_p(fb_off=24)),
            dict(src_len=1),
            dict(aux_len1=1),
            dict(params=chain_p(rsvd_hi=1))]


def tree_case(alg=1, leaf_count=4096, node_len=32, src_len=None, aux_len0=119, child_off=55,
              height_off=118, index_off=115, scratch=0x1000, out_len=0, aux_len1=0,
              stack_limit=3):
    """A TREE descriptor at its bounds (SHA-256: two-block template of 119 bytes)."""
    p = m.pack(m.TREE, dict(leaf_count=leaf_count, node_len=node_len, child_off=child_off,
                            height_off=height_off, index_off=index_off,
                            stack_limit=stack_limit, scratch_addr=scratch))
    return {"op": m.OP_TREE, "alg": alg, "flags": m.F_FIRST | m.F_LAST, "tag": 0x7EE,
            "src_len": leaf_count * node_len if src_len is None else src_len,
            "aux_len0": aux_len0, "aux_len1": aux_len1, "out_len": out_len, "params": p}


def tree_bad_cases():
    """One TREE rule broken each (tree_case arguments)."""
    return [dict(src_len=4096 * 32 - 1),
            dict(node_len=33, child_off=0, height_off=0xFF, index_off=0xFF),
            dict(node_len=0, child_off=0),
            dict(child_off=56),
            dict(height_off=119),
            dict(index_off=116),
            dict(aux_len0=120, height_off=0xFF, index_off=0xFF, child_off=0),
            dict(scratch=0x1020),
            dict(out_len=16),
            dict(aux_len1=1),
            dict(leaf_count=0),
            dict(leaf_count=4097)]


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_qm_invalid(dut):
    tb = QmTb(dut, 0xB0_0005, **PARAMS)
    await tb.start()
    enable_all(tb, sq_log2=5, weight=2)
    tb.queues[0].feed = directed_cases(tb)
    for q in range(tb.nq):
        descs = []
        for d in valid_descs(tb, 60, q << 16):
            if tb.rng.random() < 0.5:
                d = m.random_mutation(tb.rng, d)
                if tb.rng.random() < 0.3:
                    d = m.random_mutation(tb.rng, d)
            descs.append(d)
        tb.queues[q].feed += descs
    await tb.run_until(tb.all_done, 100000, "all descriptors")
    tb.check_all_done()
    bad = sum(1 for qq in tb.queues for e in qq.subs if e["status"] != m.ST_OK)
    dut._log.info("descriptors %d, invalid %d", sum(len(q.subs) for q in tb.queues), bad)
    assert bad > 20 * tb.nq, "too few invalid descriptors exercised"
