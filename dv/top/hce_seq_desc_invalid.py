"""Descriptor-validation sequence: at least one descriptor per DESC_INVALID detail code of the
queue manager's specification (reserved bytes and bits, op and alg codes, algorithm not allowed
for the operation, illegal flags, context and key slots out of range, out_len beyond a fixed
digest, address bits above bit 47, params where none are allowed, CHAIN and TREE parameters),
each with exactly one failing check, between valid jobs that must complete normally. Valid
descriptors for functions this build does not run yet (HMAC, CHAIN, a session part) expect
UNSUPPORTED."""

from __future__ import annotations

import hce_tlm as tlm
from hce_seq_bulk import ALGS, make_item
from hce_seq_jobs import HceSeqJobs

ONE_SHOT = tlm.FLAG_FIRST | tlm.FLAG_LAST
A = tlm.ALG_CODE


def chain_params(steps=5, ctr_off0=0, ctr_off1=0xFF, width=4, fb_off=8, fb_len=32,
                 rsvd=0) -> bytes:
    """hce_chain_params_t, bytes 48..63 of the descriptor."""
    return bytes([steps, ctr_off0, ctr_off1, width, fb_off, fb_len]) + \
        rsvd.to_bytes(2, "little") + (1).to_bytes(4, "little") + (64).to_bytes(4, "little")


def tree_params(leaves=8, rsvd=0, scratch=0x1000) -> bytes:
    """hce_tree_params_t, bytes 48..63 of the descriptor."""
    return leaves.to_bytes(2, "little") + bytes([rsvd, 0, 64, 65, 32, 0]) + \
        scratch.to_bytes(8, "little")


def invalid_cases(cfg: tlm.HceConfig):
    """(name, descriptor field overrides): one failing check each."""
    op = {"out_len": 0}  # operations other than HASH: no out_len check in the way
    return (
        ("rsvd0", {"rsvd0": 0x01}),
        ("rsvd1", {"rsvd1": 0x8000}),
        ("flags_rsvd6", {"flags_rsvd": 0x1}),
        ("flags_rsvd7", {"flags_rsvd": 0x2}),
        ("alg_rsvd", {"alg_rsvd": 0x8}),
        ("op5", {"op": 5}),
        ("op255", {"op": 0xFF}),
        ("alg6", {"alg": 6}),
        ("alg7", {"alg": 7}),
        ("hmac_sha3", dict(op, op=tlm.OP_HMAC, alg=A["sha3_256"])),
        ("kmac_sha256", dict(op, op=tlm.OP_KMAC, alg=A["sha256"])),
        ("chain_cshake", dict(op, op=tlm.OP_CHAIN, alg=A["cshake128"], params=chain_params())),
        ("xof_on_hash", {"flags": ONE_SHOT | tlm.FLAG_XOF}),
        ("squeeze_with_first", dict(op, alg=A["shake128"],
                                    flags=tlm.FLAG_FIRST | tlm.FLAG_SQUEEZE)),
        ("squeeze_sha256", dict(op, alg=A["sha256"], flags=tlm.FLAG_SQUEEZE)),
        ("chain_not_one_shot", dict(op, op=tlm.OP_CHAIN, alg=A["sha256"],
                                    flags=tlm.FLAG_FIRST, params=chain_params())),
        ("ctx_slot_session", {"flags": tlm.FLAG_FIRST, "ctx_slot": cfg.num_contexts}),
        ("ctx_slot_chain", dict(op, op=tlm.OP_CHAIN, alg=A["sha256"], params=chain_params(),
                                ctx_slot=cfg.num_contexts)),
        ("key_slot_hmac", dict(op, op=tlm.OP_HMAC, alg=A["sha256"], key_slot=cfg.num_keys)),
        ("out_len_hmac", dict(op=tlm.OP_HMAC, alg=A["sha256"], out_len=33)),
        ("src_addr_bit48", {"src_addr": lambda a: a | (1 << 48)}),
        ("dst_addr_bit63", {"dst_addr": lambda a: a | (1 << 63)}),
        ("aux_addr_bit50", {"aux_addr": lambda a: a | (1 << 50)}),
        ("params_hash", {"params": bytes(15) + b"\x01"}),
        ("params_hmac", dict(op, op=tlm.OP_HMAC, alg=A["sha256"], params=b"\x80" + bytes(15))),
        ("chain_steps0", dict(op, op=tlm.OP_CHAIN, alg=A["sha256"],
                              params=chain_params(steps=0))),
        ("chain_width5", dict(op, op=tlm.OP_CHAIN, alg=A["sha512"],
                              params=chain_params(width=5))),
        ("chain_rsvd", dict(op, op=tlm.OP_CHAIN, alg=A["shake256"],
                            params=chain_params(rsvd=0x0100))),
        ("tree_leaves0", dict(op, op=tlm.OP_TREE, alg=A["sha256"], params=tree_params(0))),
        ("tree_leaves4097", dict(op, op=tlm.OP_TREE, alg=A["sha256"],
                                 params=tree_params(4097))),
        ("tree_scratch_bit48", dict(op, op=tlm.OP_TREE, alg=A["sha512"],
                                    params=tree_params(scratch=1 << 48))),
    )


def unsupported_cases(cfg: tlm.HceConfig):
    """Valid descriptors for functions this build does not run yet: UNSUPPORTED."""
    op = {"out_len": 0}
    return (
        ("hmac_sha256", dict(op, op=tlm.OP_HMAC, alg=A["sha256"], key_slot=cfg.num_keys - 1)),
        ("chain_sha256", dict(op, op=tlm.OP_CHAIN, alg=A["sha256"], params=chain_params())),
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
