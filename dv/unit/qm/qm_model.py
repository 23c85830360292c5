"""Descriptor layout and the queue manager's validation rules, written from the specification
(descriptor layout of the package, doc/units/qm.rst detail codes). No test in this file."""

import random

ADDR_W = 48

OP_HASH, OP_HMAC, OP_KMAC, OP_CHAIN, OP_TREE = range(5)
SHA2_ALGS = [0, 1, 2, 3, 4, 5]
KECCAK_ALGS = [8, 9, 10, 11, 12, 13, 14, 15]
XOF_ALGS = [12, 13, 14, 15]
CSHAKE_ALGS = [14, 15]
DIGEST = {0: 28, 1: 32, 2: 48, 3: 64, 4: 28, 5: 32, 8: 28, 9: 32, 10: 48, 11: 64, 12: 32,
          13: 64, 14: 32, 15: 64}

ST_OK = 0x00
ST_DESC_INVALID = 0x01
ST_DESC_BUS = 0x02
ST_DESC_ECC = 0x03
ST_ABORTED = 0x0F

# DESC_INVALID detail codes, in check order.
DET_RSVD_BYTE3 = 1
DET_RSVD_BYTES6_7 = 2
DET_RSVD_FLAGS = 3
DET_RSVD_ALG = 4
DET_OP = 5
DET_ALG = 6
DET_ALG_FOR_OP = 7
DET_FLAGS = 8
DET_CTX_SLOT = 9
DET_KEY_SLOT = 10
DET_OUT_LEN = 11
DET_ADDR = 12
DET_PARAMS_SET = 13
DET_PARAMS = 14

# Flag bits (descriptor byte 2).
F_FIRST, F_LAST, F_SQUEEZE, F_FENCE, F_IRQ, F_XOF = (1 << i for i in range(6))

# Field: (lsb bit position in the 512-bit descriptor, width).
FIELDS = {
    "op": (0, 8), "alg": (8, 4), "alg_rsvd": (12, 4), "flags": (16, 6), "flags_rsvd": (22, 2),
    "rsvd0": (24, 8), "ctx_slot": (32, 8), "key_slot": (40, 8), "rsvd1": (48, 16),
    "tag": (64, 32), "out_len": (96, 32), "src_addr": (128, 64), "dst_addr": (192, 64),
    "aux_addr": (256, 64), "src_len": (320, 32), "aux_len0": (352, 16), "aux_len1": (368, 16),
    "params": (384, 128),
}
CHAIN = {"steps": (0, 8), "ctr_off0": (8, 8), "ctr_off1": (16, 8), "ctr_width": (24, 8),
         "fb_off": (32, 8), "fb_len": (40, 8), "rsvd": (48, 16), "ctr_start": (64, 32),
         "prefix_len": (96, 32)}
TREE = {"leaf_count": (0, 16), "rsvd": (16, 8), "child_off": (24, 8), "height_off": (32, 8),
        "index_off": (40, 8), "node_len": (48, 8), "stack_limit": (56, 8),
        "scratch_addr": (64, 64)}


def pack(layout, values):
    word = 0
    for name, value in values.items():
        lsb, width = layout[name]
        assert 0 <= value < (1 << width), f"{name}={value:#x} does not fit {width} bits"
        word |= value << lsb
    return word


def unpack(layout, word):
    return {n: (word >> lsb) & ((1 << w) - 1) for n, (lsb, w) in layout.items()}


def desc_bytes(desc):
    return pack(FIELDS, desc).to_bytes(64, "little")


def expected(desc, num_contexts, num_keys):
    """Status and detail of a descriptor read without bus or ECC error."""
    d = {n: desc.get(n, 0) for n in FIELDS}
    op, alg, fl = d["op"], d["alg"], d["flags"]
    first, last, squeeze, xof = fl & F_FIRST, fl & F_LAST, fl & F_SQUEEZE, fl & F_XOF
    chain_tree = op in (OP_CHAIN, OP_TREE)
    if op == OP_HMAC:
        alg_ok = alg < 8
    elif op == OP_KMAC:
        alg_ok = alg in CSHAKE_ALGS
    elif chain_tree:
        alg_ok = alg not in CSHAKE_ALGS
    else:
        alg_ok = True
    xof_capable = (op == OP_HASH and alg in XOF_ALGS) or (op == OP_KMAC and bool(xof))
    flags_bad = (bool(xof) and op != OP_KMAC) or \
        (bool(squeeze) and (bool(first) or not xof_capable)) or \
        (chain_tree and not (first and last and not squeeze))
    ctx_used = chain_tree or bool(squeeze) or not (first and last)
    fixed = op != OP_KMAC and alg not in XOF_ALGS
    hi = lambda a: a >> ADDR_W  # noqa: E731
    params_bad = False
    if op == OP_CHAIN:
        c = unpack(CHAIN, d["params"])
        params_bad = c["rsvd"] != 0 or c["steps"] == 0 or not 1 <= c["ctr_width"] <= 4
    elif op == OP_TREE:
        t = unpack(TREE, d["params"])
        params_bad = t["rsvd"] != 0 or not 1 <= t["leaf_count"] <= 4096 or \
            hi(t["scratch_addr"]) != 0
    checks = [
        (DET_RSVD_BYTE3, d["rsvd0"] != 0),
        (DET_RSVD_BYTES6_7, d["rsvd1"] != 0),
        (DET_RSVD_FLAGS, d["flags_rsvd"] != 0),
        (DET_RSVD_ALG, d["alg_rsvd"] != 0),
        (DET_OP, op > OP_TREE),
        (DET_ALG, alg in (6, 7)),
        (DET_ALG_FOR_OP, not alg_ok),
        (DET_FLAGS, flags_bad),
        (DET_CTX_SLOT, ctx_used and d["ctx_slot"] >= num_contexts),
        (DET_KEY_SLOT, op in (OP_HMAC, OP_KMAC) and d["key_slot"] >= num_keys),
        (DET_OUT_LEN, fixed and d["out_len"] > DIGEST.get(alg, 0)),
        (DET_ADDR, any(hi(d[a]) != 0 for a in ("src_addr", "dst_addr", "aux_addr"))),
        (DET_PARAMS_SET, not chain_tree and d["params"] != 0),
        (DET_PARAMS, params_bad),
    ]
    for code, bad in checks:
        if bad:
            return ST_DESC_INVALID, code
    return ST_OK, 0


def resolved_out_len(desc):
    out_len = desc.get("out_len", 0)
    return out_len if out_len else DIGEST.get(desc.get("alg", 0), 0)


def random_valid(rng: random.Random, num_contexts, num_keys, tag):
    """A descriptor that passes every check."""
    op = rng.choice([OP_HASH] * 4 + [OP_HMAC, OP_KMAC, OP_CHAIN, OP_TREE])
    if op == OP_HMAC:
        alg = rng.choice(SHA2_ALGS)
    elif op == OP_KMAC:
        alg = rng.choice(CSHAKE_ALGS)
    elif op in (OP_CHAIN, OP_TREE):
        alg = rng.choice(SHA2_ALGS + KECCAK_ALGS[:6])
    else:
        alg = rng.choice(SHA2_ALGS + KECCAK_ALGS)
    flags = F_FIRST | F_LAST
    if op in (OP_HASH, OP_HMAC, OP_KMAC) and rng.random() < 0.3:
        flags = rng.choice([0, F_FIRST, F_LAST])
    if op == OP_KMAC and rng.random() < 0.5:
        flags |= F_XOF
    if rng.random() < 0.3:
        flags |= F_IRQ
    d = {"op": op, "alg": alg, "flags": flags, "tag": tag,
         "ctx_slot": rng.randrange(num_contexts), "key_slot": rng.randrange(num_keys),
         "src_addr": rng.getrandbits(ADDR_W), "dst_addr": rng.getrandbits(ADDR_W),
         "aux_addr": rng.getrandbits(ADDR_W), "src_len": rng.getrandbits(32),
         "aux_len0": rng.getrandbits(16), "aux_len1": rng.getrandbits(16)}
    fixed = op != OP_KMAC and alg not in XOF_ALGS
    d["out_len"] = rng.randrange(DIGEST[alg] + 1) if fixed else rng.getrandbits(32)
    if op == OP_CHAIN:
        d["params"] = pack(CHAIN, {"steps": rng.randrange(1, 256), "ctr_width": rng.randrange(1, 5),
                                   "ctr_off0": rng.getrandbits(8), "ctr_off1": rng.getrandbits(8),
                                   "fb_off": rng.getrandbits(8), "fb_len": rng.getrandbits(8),
                                   "ctr_start": rng.getrandbits(32),
                                   "prefix_len": rng.getrandbits(32)})
    elif op == OP_TREE:
        d["params"] = pack(TREE, {"leaf_count": rng.randrange(1, 4097),
                                  "child_off": rng.getrandbits(8),
                                  "height_off": rng.getrandbits(8), "index_off": rng.getrandbits(8),
                                  "node_len": rng.getrandbits(8), "stack_limit": rng.getrandbits(8),
                                  "scratch_addr": rng.getrandbits(ADDR_W)})
    assert expected(d, num_contexts, num_keys) == (ST_OK, 0), d
    return d


def random_mutation(rng: random.Random, d):
    """One random change that may or may not break the descriptor."""
    d = dict(d)
    kind = rng.randrange(14)
    if kind == 0:
        d["rsvd0"] = rng.randrange(1, 256)
    elif kind == 1:
        d["rsvd1"] = rng.randrange(1, 1 << 16)
    elif kind == 2:
        d["flags_rsvd"] = rng.randrange(1, 4)
    elif kind == 3:
        d["alg_rsvd"] = rng.randrange(1, 16)
    elif kind == 4:
        d["op"] = rng.randrange(5, 256)
    elif kind == 5:
        d["alg"] = rng.randrange(16)
    elif kind == 6:
        d["flags"] = rng.getrandbits(6)
    elif kind == 7:
        d["ctx_slot"] = rng.getrandbits(8)
    elif kind == 8:
        d["key_slot"] = rng.getrandbits(8)
    elif kind == 9:
        d["out_len"] = rng.choice([rng.randrange(70), rng.getrandbits(32)])
    elif kind == 10:
        d[rng.choice(["src_addr", "dst_addr", "aux_addr"])] = rng.getrandbits(64)
    elif kind == 11:
        d["params"] = rng.getrandbits(128) if rng.random() < 0.5 else 1 << rng.randrange(128)
    elif kind == 12:
        d["op"] = rng.randrange(5)
    else:
        d["flags"] = d.get("flags", 0) ^ (1 << rng.randrange(6))
    return d
