"""hce_qm descriptor validation: one directed descriptor per DESC_INVALID detail code, then
random descriptors (half valid, half with one or two random mutations) on every queue; each
leaves as a job exactly when the specification's rules accept it, else as a DESC_INVALID direct
completion with the detail code of the first failing check."""

import cocotb

import qm_model as m
from qm_config import PARAMS
from qm_tb import QmTb, enable_all, valid_descs


def directed_cases(tb):
    base = {"op": m.OP_HASH, "alg": 1, "flags": m.F_FIRST | m.F_LAST, "tag": 0x5A5A}
    cases = [
        dict(base, rsvd0=1),
        dict(base, rsvd1=0x8000),
        dict(base, flags_rsvd=2),
        dict(base, alg_rsvd=8),
        dict(base, op=5),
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
        # accepted corner cases
        dict(base, alg=12, out_len=0xFFFF_FFFF),
        dict(base, op=m.OP_KMAC, alg=15, out_len=1000, flags=m.F_FIRST | m.F_LAST | m.F_XOF),
        dict(base, op=m.OP_KMAC, alg=15, flags=m.F_SQUEEZE | m.F_XOF, ctx_slot=tb.ncx - 1),
        dict(base, alg=13, flags=m.F_SQUEEZE | m.F_LAST, ctx_slot=0),
        dict(base, out_len=32, src_addr=(1 << 48) - 1),
        dict(base, op=m.OP_TREE, params=m.pack(m.TREE, {"leaf_count": 4096})),
    ]
    codes = {m.expected(c, tb.ncx, tb.nkeys)[1] for c in cases}
    assert codes == set(range(15)), f"directed cases miss codes {set(range(15)) - codes}"
    return cases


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
