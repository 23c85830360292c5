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
DET_AUX_LEN = 15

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
         "rsvd_hi": (96, 32)}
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


BLOCK = {0: 64, 1: 64, 2: 128, 3: 128, 4: 128, 5: 128, 8: 144, 9: 136, 10: 104, 11: 72,
         12: 168, 13: 136, 14: 168, 15: 136}


def template_max(alg, tree):
    """Largest template: one block (CHAIN) or two blocks (TREE) with the padding's 0x80 byte
    and length field (8 bytes SHA-224/256, 16 the SHA-512 family), one rate block less the
    sponge padding byte (SHA-3, SHAKE)."""
    blocks = 2 if tree else 1
    if alg in (0, 1):
        return blocks * 64 - 9
    if alg in SHA2_ALGS:
        return blocks * 128 - 17
    return BLOCK.get(alg, 1) - 1


def chain_bad(d, c):
    alg, t = d["alg"], d["aux_len0"]
    w = c["ctr_width"]
    return (c["rsvd"] != 0 or c["rsvd_hi"] != 0 or c["steps"] == 0 or not 1 <= w <= 4 or
            c["ctr_off0"] + w > t or (c["ctr_off1"] != 0xFF and c["ctr_off1"] + w > t) or
            not 1 <= c["fb_len"] <= DIGEST.get(alg, 0) or c["fb_off"] + c["fb_len"] > t or
            not 1 <= t <= template_max(alg, False) or d["aux_len1"] != 0 or d["src_len"] != 0)


def tree_bad(d, t):
    alg, n, tl = d["alg"], t["node_len"], d["aux_len0"]
    return (t["rsvd"] != 0 or not 1 <= t["leaf_count"] <= 4096 or
            not 1 <= n <= DIGEST.get(alg, 0) or d["src_len"] != t["leaf_count"] * n or
            t["child_off"] + 2 * n > tl or
            (t["height_off"] != 0xFF and t["height_off"] >= tl) or
            (t["index_off"] != 0xFF and t["index_off"] + 4 > tl) or
            not 1 <= tl <= template_max(alg, True) or d["out_len"] not in (0, n) or
            d["aux_len1"] != 0 or t["scratch_addr"] % 64 != 0 or
            (t["scratch_addr"] >> ADDR_W) != 0)


FLAG_VERIFY = 2  # flags_rsvd bit 1 = byte 2 bit 7, legal in a build with VERIFY
FLAG_MASKED = 1  # flags_rsvd bit 0 = byte 2 bit 6


def expected(desc, num_contexts, num_keys, verify=False):
    """Status and detail of a descriptor read without bus or ECC error; verify: the build has
    the recomputation option (the descriptor's verify flag is legal)."""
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
        params_bad = chain_bad(d, c)
    elif op == OP_TREE:
        params_bad = tree_bad(d, unpack(TREE, d["params"]))
    checks = [
        (DET_RSVD_BYTE3, d["rsvd0"] != 0),
        (DET_RSVD_BYTES6_7, d["rsvd1"] != 0),
        (DET_RSVD_FLAGS, (d["flags_rsvd"] & (FLAG_MASKED if verify else 3)) != 0),
        (DET_RSVD_ALG, d["alg_rsvd"] != 0),
        # op 5 (SAMPLE) is known in this build; the bench never sends it (its rules are
        # checked at the top level, test_sample_invalid)
        (DET_OP, op > OP_TREE and op != 5),
        (DET_ALG, alg in (6, 7)),
        (DET_ALG_FOR_OP, not alg_ok),
        (DET_FLAGS, flags_bad),
        (DET_CTX_SLOT, ctx_used and d["ctx_slot"] >= num_contexts),
        (DET_KEY_SLOT, op in (OP_HMAC, OP_KMAC) and d["key_slot"] >= num_keys),
        (DET_OUT_LEN, fixed and d["out_len"] > DIGEST.get(alg, 0)),
        (DET_ADDR, any(hi(d[a]) != 0 for a in ("src_addr", "dst_addr", "aux_addr"))),
        (DET_PARAMS_SET, not chain_tree and d["params"] != 0),
        (DET_PARAMS, params_bad),
        (DET_AUX_LEN, op == OP_KMAC and d["aux_len0"] != 0),
    ]
    for code, bad in checks:
        if bad:
            return ST_DESC_INVALID, code
    return ST_OK, 0


def resolved_out_len(desc):
    if desc.get("op", 0) == OP_TREE:
        return unpack(TREE, desc.get("params", 0))["node_len"]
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
    if op == OP_KMAC:
        d["aux_len0"] = 0
    if op == OP_CHAIN:
        tl = rng.randrange(8, template_max(alg, False) + 1)
        w = rng.randrange(1, 5)
        fb_len = rng.randrange(1, min(DIGEST[alg], tl) + 1)
        d["aux_len0"], d["aux_len1"], d["src_len"] = tl, 0, 0
        d["params"] = pack(CHAIN, {"steps": rng.randrange(1, 256), "ctr_width": w,
                                   "ctr_off0": rng.randrange(tl - w + 1),
                                   "ctr_off1": rng.choice([0xFF, rng.randrange(tl - w + 1)]),
                                   "fb_off": rng.randrange(tl - fb_len + 1), "fb_len": fb_len,
                                   "ctr_start": rng.getrandbits(32)})
    elif op == OP_TREE:
        tmax = template_max(alg, True)
        n = rng.randrange(1, min(DIGEST[alg], (tmax - 4) // 2) + 1)
        tl = rng.randrange(2 * n + 4, tmax + 1)
        leaves = rng.randrange(1, 4097)
        d["aux_len0"], d["aux_len1"], d["src_len"] = tl, 0, leaves * n
        d["out_len"] = rng.choice([0, n])
        d["params"] = pack(TREE, {"leaf_count": leaves,
                                  "child_off": rng.randrange(tl - 2 * n + 1),
                                  "height_off": rng.choice([0xFF, rng.randrange(tl)]),
                                  "index_off": rng.choice([0xFF, rng.randrange(tl - 3)]),
                                  "node_len": n, "stack_limit": rng.getrandbits(8),
                                  "scratch_addr": rng.getrandbits(ADDR_W - 6) << 6})
    assert expected(d, num_contexts, num_keys) == (ST_OK, 0), d
    return d


def random_mutation(rng: random.Random, d):
    """One random change that may or may not break the descriptor."""
    d = dict(d)
    kind = rng.randrange(16)
    if kind == 0:
        d["rsvd0"] = rng.randrange(1, 256)
    elif kind == 1:
        d["rsvd1"] = rng.randrange(1, 1 << 16)
    elif kind == 2:
        d["flags_rsvd"] = rng.randrange(1, 4)
    elif kind == 3:
        d["alg_rsvd"] = rng.randrange(1, 16)
    elif kind == 4:
        d["op"] = rng.randrange(6, 256)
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
    elif kind == 13:
        # a length near its limit: the CHAIN/TREE template, leaf and KMAC rules
        f = rng.choice(["src_len", "aux_len0", "aux_len1"])
        d[f] = max(0, min((1 << FIELDS[f][1]) - 1, d.get(f, 0) + rng.choice([-1, 1, 2])))
    elif kind == 14:
        # one parameter byte moved by one (offsets, widths, lengths at their bounds)
        b = rng.randrange(16)
        old = (d.get("params", 0) >> (8 * b)) & 0xFF
        new = (old + rng.choice([-1, 1])) & 0xFF
        d["params"] = d.get("params", 0) ^ ((old ^ new) << (8 * b))
    else:
        d["flags"] = d.get("flags", 0) ^ (1 << rng.randrange(6))
    return d
