"""test_sample_invalid: DESC_INVALID for every bad SAMPLE parameter (programming page, "SAMPLE
jobs"), one failing rule per descriptor, between valid SAMPLE jobs that must complete normally:
algorithm other than SHAKE128/256, flags other than one-shot, out_len other than N x
coefficient bytes, w > g, w = 0, q = 0, q > 2^w, N = 0, N > 1,024, an unsupported g, a
coefficient size other than 2 or 4, 2-byte coefficients with q > 2^16, a reserved value map, a
map with the wrong g, w or q, reserved format bits and bytes, and a non-empty auxiliary buffer.
The detail code of each comes from the model; each case is also checked to be invalid there."""

import random

import pyuvm

import hce_sample_model as sm
import hce_tlm as tlm
from hce_base_test import HceBaseTest
from hce_sample_items import ML_KEM_SAMPLE_NTT, require_sample, sample_item, standard_item
from hce_seq_jobs import HceSeqJobs

A = tlm.ALG_CODE
ONE_SHOT = tlm.FLAG_FIRST | tlm.FLAG_LAST


def prm(**kw) -> bytes:
    base = dict(coef_count=256, group_bits=12, width_bits=12, modulus=3329, coef_bytes=2)
    base.update(kw)
    return tlm.HceSampleParams(**base).pack()


def cases():
    """(name, descriptor overrides, expected detail) for an ML-KEM-like base job (N = 256,
    2-byte coefficients, out_len 512)."""
    d = tlm.HceTlm
    return (
        ("alg_sha3_256", {"alg": A["sha3_256"]}, d.DETAIL_ALG_FOR_OP),
        ("alg_cshake128", {"alg": A["cshake128"]}, d.DETAIL_ALG_FOR_OP),
        ("flags_first_only", {"flags": tlm.FLAG_FIRST}, d.DETAIL_FLAGS),
        ("flags_last_only", {"flags": tlm.FLAG_LAST}, d.DETAIL_FLAGS),
        ("flags_squeeze", {"flags": tlm.FLAG_LAST | tlm.FLAG_SQUEEZE}, d.DETAIL_FLAGS),
        ("flags_xof", {"flags": ONE_SHOT | tlm.FLAG_XOF}, d.DETAIL_FLAGS),
        ("out_len_short", {"out_len": 510}, d.DETAIL_OUT_LEN),
        ("out_len_long", {"out_len": 514}, d.DETAIL_OUT_LEN),
        ("out_len_zero", {"out_len": 0}, d.DETAIL_OUT_LEN),
        ("w_above_g", {"params": prm(width_bits=13, modulus=3329)}, d.DETAIL_OP_PARAMS),
        ("w_zero", {"params": prm(width_bits=0, modulus=1)}, d.DETAIL_OP_PARAMS),
        ("q_zero", {"params": prm(modulus=0)}, d.DETAIL_OP_PARAMS),
        ("q_above_2w", {"params": prm(width_bits=11, modulus=2049)}, d.DETAIL_OP_PARAMS),
        ("n_zero", {"params": prm(coef_count=0), "out_len": 0}, d.DETAIL_OP_PARAMS),
        ("n_1025", {"params": prm(coef_count=1025), "out_len": 2050}, d.DETAIL_OP_PARAMS),
        ("g_10", {"params": prm(group_bits=10, width_bits=10, modulus=1000)},
         d.DETAIL_OP_PARAMS),
        ("g_32", {"params": prm(group_bits=32, width_bits=12)}, d.DETAIL_OP_PARAMS),
        ("g_0", {"params": prm(group_bits=0, width_bits=0, modulus=1)}, d.DETAIL_OP_PARAMS),
        ("cb_3", {"params": prm(coef_bytes=3), "out_len": 768}, d.DETAIL_OP_PARAMS),
        ("cb_1", {"params": prm(coef_bytes=1), "out_len": 256}, d.DETAIL_OP_PARAMS),
        ("cb_2_q_17_bits", {"params": prm(group_bits=24, width_bits=23, modulus=sm.ML_DSA_Q)},
         d.DETAIL_OP_PARAMS),
        ("map_3", {"params": prm(group_bits=4, width_bits=4, modulus=15, coef_map=3)},
         d.DETAIL_OP_PARAMS),
        ("eta2_q9", {"params": prm(group_bits=4, width_bits=4, modulus=9, coef_map=1)},
         d.DETAIL_OP_PARAMS),
        ("eta4_g8", {"params": prm(group_bits=8, width_bits=4, modulus=9, coef_map=2)},
         d.DETAIL_OP_PARAMS),
        ("eta4_w3", {"params": prm(group_bits=4, width_bits=3, modulus=8, coef_map=2)},
         d.DETAIL_OP_PARAMS),
        ("fmt_bit3", {"params": prm(fmt_rsvd=0x08)}, d.DETAIL_OP_PARAMS),
        ("fmt_bit7", {"params": prm(fmt_rsvd=0x80)}, d.DETAIL_OP_PARAMS),
        ("rsvd_byte57", {"params": prm(rsvd=1)}, d.DETAIL_OP_PARAMS),
        ("rsvd_byte63", {"params": prm(rsvd=1 << 48)}, d.DETAIL_OP_PARAMS),
        ("aux_len0", {"aux_len0": 4}, d.DETAIL_OP_PARAMS),
        ("aux_len1", {"aux_len1": 1}, d.DETAIL_OP_PARAMS),
    )


@pyuvm.test()
class test_sample_invalid(HceBaseTest):
    SEED = 2202
    MAX_CYCLES = 600_000

    async def body(self):
        env = self.env
        await require_sample(env)
        rng = random.Random(self.SEED)
        nq = self.cfg.num_queues
        for q in range(nq):
            await env.driver.setup_queue(q, sq_log2=3, cq_log2=3, irq_mode=(q % 2 == 0))
        items = []
        checks = []
        for k, (name, ovr, detail) in enumerate(cases()):
            q = k % nq
            it = sample_item(q, "shake128", rng.randbytes(34), 12, 12, sm.ML_KEM_Q, 256, 2,
                             name=f"invalid_{name}")
            it.desc_overrides.update(ovr)
            items.append(it)
            checks.append((it, name, detail))
            if k % 4 == 0:
                items.append(standard_item(q, ML_KEM_SAMPLE_NTT, rng))
        await self.run_seqs([HceSeqJobs("invalid", items=items, rng=rng, max_gap_ns=200)])
        await self.wait_done()
        for it, name, detail in checks:
            exp = it.expect
            if exp is None or exp.status != tlm.ST_DESC_INVALID or exp.detail != detail:
                env.sb.error(f"{name}: the model predicts "
                             f"{None if exp is None else tlm.STATUS_NAME.get(exp.status)} "
                             f"detail {None if exp is None else exp.detail}, the case is meant "
                             f"as DESC_INVALID detail {detail}")
        self.record_perf(f"sample_invalid_cases={len(checks)} INFO")
