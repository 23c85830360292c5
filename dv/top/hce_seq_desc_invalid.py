"""Descriptor-validation sequence: at least one descriptor per DESC_INVALID detail code of the
queue manager's specification (reserved bytes and bits, op and alg codes, algorithm not allowed
for the operation, illegal flags, context and key slots out of range, out_len beyond a fixed
digest, address bits above bit 47, params where none are allowed, CHAIN and TREE parameters,
and each CHAIN, TREE and KMAC rule of the descriptor rules: counter, feedback, child, height and
index offsets inside the template, the template size with its padding, the leaves filling the
source, out_len of a TREE, the scratch alignment, unused lengths zero, KMAC aux_len0 zero), each
with exactly one failing check, between valid jobs that must complete normally, and valid
HMAC and CHAIN descriptors (UNSUPPORTED on a build without the function, else KEY_EMPTY and
CTX_INVALID here); the expected status and detail of every descriptor come from the model."""

from __future__ import annotations

import hce_tlm as tlm
from hce_seq_bulk import ALGS, make_item
from hce_seq_jobs import HceSeqJobs

ONE_SHOT = tlm.FLAG_FIRST | tlm.FLAG_LAST
A = tlm.ALG_CODE


def chain_params(steps=5, ctr_off0=0, ctr_off1=0xFF, width=4, fb_off=8, fb_len=32,
                 rsvd=0, rsvd_hi=0) -> bytes:
    """hce_chain_params_t, bytes 48..63 of the descriptor."""
    return bytes([steps, ctr_off0, ctr_off1, width, fb_off, fb_len]) + \
        rsvd.to_bytes(2, "little") + (1).to_bytes(4, "little") + rsvd_hi.to_bytes(4, "little")


def chain_desc(aux_len0=40, src_len=0, aux_len1=0, **params) -> dict:
    """CHAIN descriptor fields: a 40-byte template (counter at 0, feedback at 8..39), no
    source; valid for every algorithm but cSHAKE unless a field or parameter is overridden."""
    return {"op": tlm.OP_CHAIN, "params": chain_params(**params), "aux_len0": aux_len0,
            "src_len": src_len, "aux_len1": aux_len1}


def tree_params(leaves=8, rsvd=0, scratch=0x1000, child_off=0, height_off=64, index_off=65,
                node_len=32) -> bytes:
    """hce_tree_params_t, bytes 48..63 of the descriptor."""
    return leaves.to_bytes(2, "little") + \
        bytes([rsvd, child_off, height_off, index_off, node_len, 0]) + \
        scratch.to_bytes(8, "little")


def tree_desc(leaves=8, node_len=32, src_len=None, aux_len0=69, out_len=0, aux_len1=0,
              **params) -> dict:
    """TREE descriptor fields: eight 32-byte leaves, a 69-byte template (children at 0..63,
    height at 64, index at 65..68); valid for SHA-256 and wider unless overridden."""
    return {"op": tlm.OP_TREE, "params": tree_params(leaves=leaves, node_len=node_len, **params),
            "src_len": leaves * node_len if src_len is None else src_len,
            "aux_len0": aux_len0, "out_len": out_len, "aux_len1": aux_len1}


def invalid_cases(cfg: tlm.HceConfig):
    """(name, descriptor field overrides): one failing check each."""
    op = {"out_len": 0}  # operations other than HASH: no out_len check in the way
    return (
        ("rsvd0", {"rsvd0": 0x01}),
        ("rsvd1", {"rsvd1": 0x8000}),
        ("flags_rsvd6", {"flags_rsvd": 0x1}),
        ("flags_rsvd7", {"flags_rsvd": 0x2}),
        ("alg_rsvd", {"alg_rsvd": 0x8}),
        ("op6", {"op": 6}),
        ("op255", {"op": 0xFF}),
        ("alg6", {"alg": 6}),
        ("alg7", {"alg": 7}),
        ("hmac_sha3", dict(op, op=tlm.OP_HMAC, alg=A["sha3_256"])),
        ("kmac_sha256", dict(op, op=tlm.OP_KMAC, alg=A["sha256"])),
        ("chain_cshake", dict(op, alg=A["cshake128"], **chain_desc())),
        ("xof_on_hash", {"flags": ONE_SHOT | tlm.FLAG_XOF}),
        ("squeeze_with_first", dict(op, alg=A["shake128"],
                                    flags=tlm.FLAG_FIRST | tlm.FLAG_SQUEEZE)),
        ("squeeze_sha256", dict(op, alg=A["sha256"], flags=tlm.FLAG_SQUEEZE)),
        ("chain_not_one_shot", dict(op, alg=A["sha256"], flags=tlm.FLAG_FIRST,
                                    **chain_desc())),
        ("ctx_slot_session", {"flags": tlm.FLAG_FIRST, "ctx_slot": cfg.num_contexts}),
        ("ctx_slot_chain", dict(op, alg=A["sha256"], ctx_slot=cfg.num_contexts,
                                **chain_desc())),
        ("key_slot_hmac", dict(op, op=tlm.OP_HMAC, alg=A["sha256"], key_slot=cfg.num_keys)),
        ("out_len_hmac", dict(op=tlm.OP_HMAC, alg=A["sha256"], out_len=33)),
        ("src_addr_bit48", {"src_addr": lambda a: a | (1 << 48)}),
        ("dst_addr_bit63", {"dst_addr": lambda a: a | (1 << 63)}),
        ("aux_addr_bit50", {"aux_addr": lambda a: a | (1 << 50)}),
        ("params_hash", {"params": bytes(15) + b"\x01"}),
        ("params_hmac", dict(op, op=tlm.OP_HMAC, alg=A["sha256"], params=b"\x80" + bytes(15))),
        ("chain_steps0", dict(op, alg=A["sha256"], **chain_desc(steps=0))),
        ("chain_width5", dict(op, alg=A["sha512"], **chain_desc(width=5))),
        ("chain_rsvd", dict(op, alg=A["shake256"], **chain_desc(rsvd=0x0100))),
        ("chain_rsvd_hi", dict(op, alg=A["sha256"], **chain_desc(rsvd_hi=64))),
        ("chain_no_template", dict(op, alg=A["sha256"],
                                   **chain_desc(aux_len0=0, width=1, fb_off=0, fb_len=1))),
        ("chain_template_56", dict(op, alg=A["sha256"], **chain_desc(aux_len0=56))),
        ("chain_template_112", dict(op, alg=A["sha512"], **chain_desc(aux_len0=112))),
        ("chain_template_136", dict(op, alg=A["shake256"], **chain_desc(aux_len0=136))),
        ("chain_ctr_outside", dict(op, alg=A["sha256"], **chain_desc(ctr_off0=37))),
        ("chain_ctr1_outside", dict(op, alg=A["sha256"], **chain_desc(ctr_off1=37))),
        ("chain_fb_outside", dict(op, alg=A["sha256"], **chain_desc(aux_len0=39))),
        ("chain_fb_len0", dict(op, alg=A["sha256"], **chain_desc(fb_len=0))),
        ("chain_fb_beyond_digest", dict(op, alg=A["sha224"], **chain_desc(fb_len=29,
                                                                          aux_len0=48))),
        ("chain_src_len", dict(op, alg=A["sha256"], **chain_desc(src_len=1))),
        ("chain_aux_len1", dict(op, alg=A["sha256"], **chain_desc(aux_len1=1))),
        ("tree_leaves0", dict(op, alg=A["sha256"], **tree_desc(leaves=0))),
        ("tree_leaves4097", dict(op, alg=A["sha256"], **tree_desc(leaves=4097))),
        ("tree_scratch_bit48", dict(op, alg=A["sha512"], **tree_desc(scratch=1 << 48))),
        ("tree_scratch_unaligned", dict(op, alg=A["sha256"], **tree_desc(scratch=0x1020))),
        ("tree_src_len", dict(op, alg=A["sha256"], **tree_desc(src_len=255))),
        ("tree_node_len0", dict(op, alg=A["sha256"], **tree_desc(node_len=0))),
        ("tree_node_beyond_digest", dict(op, alg=A["sha224"], **tree_desc(node_len=29,
                                                                          aux_len0=80))),
        ("tree_children_outside", dict(op, alg=A["sha256"], **tree_desc(child_off=6))),
        ("tree_height_outside", dict(op, alg=A["sha256"], **tree_desc(height_off=69,
                                                                      aux_len0=69))),
        ("tree_index_outside", dict(op, alg=A["sha256"], **tree_desc(aux_len0=68,
                                                                     height_off=0xFF))),
        ("tree_template_120", dict(op, alg=A["sha256"], **tree_desc(aux_len0=120))),
        ("tree_template_136", dict(op, alg=A["sha3_256"], **tree_desc(aux_len0=136))),
        ("tree_out_len", dict(op, alg=A["sha256"], **tree_desc(out_len=16))),
        ("tree_aux_len1", dict(op, alg=A["sha256"], **tree_desc(aux_len1=3))),
        ("kmac_aux_len0", dict(op, op=tlm.OP_KMAC, alg=A["cshake128"], key_slot=0,
                               aux_len0=4)),
    )


def unsupported_cases(cfg: tlm.HceConfig):
    """Valid HMAC and CHAIN descriptors beside the invalid ones: UNSUPPORTED on a build whose
    FEATURE register lacks the function, else the status the model predicts for them here
    (KEY_EMPTY: no key is loaded; CTX_INVALID: the slot holds no midstate)."""
    op = {"out_len": 0}
    return (
        ("hmac_sha256", dict(op, op=tlm.OP_HMAC, alg=A["sha256"], key_slot=cfg.num_keys - 1)),
        ("chain_sha256", dict(op, alg=A["sha256"], **chain_desc())),
    )


class HceSeqDescInvalid(HceSeqJobs):

    def __init__(self, name="hce_seq_desc_invalid", queue=0, rng=None, cfg=None):
        super().__init__(name, rng=rng)
        self.queue = queue
        self.cfg = cfg or tlm.CONFIGS["datacenter_rot"]

    def build_items(self):
        rng = self.rng
        items = []
        cases = [("invalid", c) for c in invalid_cases(self.cfg)] + \
            [("unsupported", c) for c in unsupported_cases(self.cfg)]
        for kind, (name, ov) in cases:
            items.append(make_item(rng, self.queue, rng.choice(ALGS), rng.randint(0, 600)))
            it = make_item(rng, self.queue, rng.choice(("sha256", "sha3_256", "shake128")),
                           rng.randint(1, 600))
            it.set_name(f"{kind}_{name}")
            it.desc_overrides = dict(ov)
            items.append(it)
        for alg in ("sha256", "sha512_224", "sha3_512"):
            it = make_item(rng, self.queue, alg, rng.randint(1, 300))
            it.set_name(f"invalid_out_len_{alg}")
            it.out_len = tlm.DIGEST_BYTES[alg] + 1
            items.append(it)
        items.append(make_item(rng, self.queue, rng.choice(ALGS), rng.randint(0, 600)))
        self.items = items
