"""Unit tests of the keyed-MAC part of the reference model: HMAC and KMAC job outputs of
hce_hash_model, the key store of hce_tlm (loads, zeroize, generation, pending operations,
holders, ACQUIRE statuses and policy, SECDED flips) and the prediction of HMAC and KMAC
descriptors, one-shot and as multi-part sessions.

Expected values come from cryptography (HMAC), pycryptodome (KMAC128/256, and KMACXOF from its
cSHAKE with its own SP 800-185 encoders), Python's hmac module and the OpenSSL command line, or
are typed from the specification. Run: python3 -m pytest dv/model -q
"""

import hashlib
import hmac as py_hmac
import random
import shutil
import subprocess

import pytest
from Crypto.Hash import KMAC128, KMAC256, cSHAKE128, cSHAKE256
from Crypto.Hash.cSHAKE128 import _bytepad, _encode_str, _right_encode
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives import hmac as crypto_hmac

import hce_hash_model as m
import hce_tlm as t

CFG = t.CONFIGS["datacenter_rot"]
SHA2 = ("sha224", "sha256", "sha384", "sha512", "sha512_224", "sha512_256")
CRYPTO_HASH = {"sha224": hashes.SHA224, "sha256": hashes.SHA256, "sha384": hashes.SHA384,
               "sha512": hashes.SHA512, "sha512_224": hashes.SHA512_224,
               "sha512_256": hashes.SHA512_256}
KEY_LENS = (0, 1, 8, 16, 31, 32, 55, 56, 63, 64)


def ref_hmac(alg, key, msg, out_len=0):
    h = crypto_hmac.HMAC(key, CRYPTO_HASH[alg]())
    h.update(msg)
    out = h.finalize()
    return out[:out_len] if out_len else out


def ref_kmac(alg, key, msg, s=b"", out_len=0, xof=False):
    """pycryptodome: KMAC128/KMAC256.new(), or its KMAC_Hash class for the keys and tags
    below new()'s minimums (key of the security strength, 8-byte tag), and, for KMACXOF, its
    cSHAKE with its own encoders."""
    bits = 128 if alg == "cshake128" else 256
    out_len = out_len or (32 if bits == 128 else 64)
    rate = 168 if bits == 128 else 136
    cmod = cSHAKE128 if bits == 128 else cSHAKE256
    if xof:
        new_x = _bytepad(_encode_str(key), rate) + msg + _right_encode(0)
        return cmod._new(new_x, s, b"KMAC").read(out_len)
    mod = KMAC128 if bits == 128 else KMAC256
    if len(key) >= bits // 8 and out_len >= 8:
        return mod.new(key=key, data=msg, mac_len=out_len, custom=s).digest()
    return mod.KMAC_Hash(msg, key, out_len, s, "19" if bits == 128 else "20", cmod,
                         rate).digest()


def boundary_lens(bsz, dist=9, blocks=2):
    out = set()
    for k in range(blocks + 1):
        out.update(x for x in range(k * bsz - dist, k * bsz + dist + 1) if x >= 0)
    return sorted(out)


# ------------------------------------------------------------------------------------------------
# MAC outputs
# ------------------------------------------------------------------------------------------------
@pytest.mark.parametrize("alg", SHA2)
def test_hmac_job_vs_cryptography(alg):
    rng = random.Random(sum(map(ord, alg)))
    bsz = t.BLOCK_BYTES[alg]
    lens = boundary_lens(bsz) + [bsz - 8 - 1, bsz - 16 - 1, 8192, rng.randrange(9000)]
    for i, n in enumerate(lens):
        key = rng.randbytes(KEY_LENS[i % len(KEY_LENS)])
        msg = rng.randbytes(n)
        out_len = rng.choice((0, 0, 1, rng.randint(1, t.DIGEST_BYTES[alg])))
        got = m.hmac_job(alg, key, msg, out_len)
        assert got == ref_hmac(alg, key, msg, out_len), f"{alg} key {len(key)} len {n}"
        assert got == py_hmac.new(key, msg, getattr(hashlib, alg, None) or
                                  (lambda a=alg: hashlib.new(a))).digest()[:len(got)]


def test_hmac_job_limits_and_key_blocks():
    ipad, opad = m.hmac_key_blocks("sha256", b"\x01\x02")
    assert len(ipad) == 64 and ipad[:3] == bytes([0x37, 0x34, 0x36]) and opad[63] == 0x5C
    assert len(m.hmac_key_blocks("sha384", b"")[0]) == 128
    with pytest.raises(ValueError):
        m.hmac_job("sha256", bytes(65), b"")
    with pytest.raises(ValueError):
        m.hmac_job("sha256", b"k", b"", 33)
    with pytest.raises(ValueError):
        m.hmac_job("sha3_256", b"k", b"")


@pytest.mark.parametrize("alg", ["cshake128", "cshake256"])
def test_kmac_job_vs_pycryptodome(alg):
    rng = random.Random(len(alg) + (7 if alg.endswith("256") else 0))
    rate = t.BLOCK_BYTES[alg]
    s_lens = (0, 1, 2, rate - 3, rate - 1, rate, rate + 1, 300)
    for i in range(40):
        key = rng.randbytes(KEY_LENS[i % len(KEY_LENS)] if i < 30 else rng.randrange(65))
        msg = rng.randbytes(rng.choice((0, 1, rate - 4, rate, rate + 5, rng.randrange(2000))))
        s = rng.randbytes(s_lens[i % len(s_lens)])
        out_len = rng.choice((0, 1, 32, 64, rate, rate + 1, 2 * rate + 7, rng.randrange(600)))
        for xof in (False, True):
            got = m.kmac_job(alg, key, msg, s, out_len, xof)
            assert got == ref_kmac(alg, key, msg, s, out_len, xof), \
                f"{alg} key {len(key)} msg {len(msg)} S {len(s)} out {out_len} xof {xof}"
    # the KMACXOF stream continues across squeeze parts; KMAC and KMACXOF differ (L)
    key, msg = bytes(range(32)), b"abc"
    stream = m.kmac_job(alg, key, msg, b"S", 500, True)
    assert m.kmac_job(alg, key, msg, b"S", 100, True, skip=321) == stream[321:421]
    assert m.kmac_job(alg, key, msg, b"S", 32) != stream[:32]
    with pytest.raises(ValueError):
        m.kmac_job(alg, key, msg, b"", 10, False, skip=5)


def test_mac_jobs_vs_openssl():
    exe = shutil.which("openssl")
    assert exe, "openssl command line not found: the OpenSSL MAC check cannot run"
    rng = random.Random(77)
    names = {"sha224": "SHA224", "sha256": "SHA256", "sha384": "SHA384", "sha512": "SHA512",
             "sha512_224": "SHA512-224", "sha512_256": "SHA512-256"}
    for alg, dname in names.items():
        for klen in (0, 20, 64):
            key, msg = rng.randbytes(klen), rng.randbytes(rng.randrange(300))
            res = subprocess.run([exe, "mac", "-digest", dname, "-macopt", f"hexkey:{key.hex()}",
                                  "-binary", "HMAC"], input=msg, capture_output=True, check=True)
            assert m.hmac_job(alg, key, msg) == res.stdout, f"openssl HMAC {alg} key {klen}"
    # OpenSSL's KMAC takes keys of 4 bytes or more
    for alg, name in (("cshake128", "KMAC128"), ("cshake256", "KMAC256")):
        for klen, slen, out_len, xof in ((4, 0, 32, False), (64, 200, 300, False),
                                         (17, 5, 170, True)):
            key, s, msg = rng.randbytes(klen), rng.randbytes(slen), rng.randbytes(99)
            cmd = [exe, "mac", "-macopt", f"hexkey:{key.hex()}", "-macopt", f"size:{out_len}",
                   "-binary"]
            if s:
                cmd += ["-macopt", f"hexcustom:{s.hex()}"]
            if xof:
                cmd += ["-macopt", "xof:1"]
            res = subprocess.run(cmd + [name], input=msg, capture_output=True, check=True)
            assert m.kmac_job(alg, key, msg, s, out_len, xof) == res.stdout, \
                f"openssl {name} key {klen} S {slen} out {out_len} xof {xof}"


# ------------------------------------------------------------------------------------------------
# Register words
# ------------------------------------------------------------------------------------------------
def test_key_register_words():
    assert t.key_ctrl_word(3, 64, t.POL_HMAC_SHA256) == 0x80044003
    assert t.key_ctrl_word(15, 1, 0xFF, commit=False) == 0x00FF010F
    assert t.key_zeroize_word(1) == 0x80000001
    words = t.key_data_words(bytes(range(1, 6)))
    assert words[0] == 0x04030201 and words[1] == 0x05 and words[2:] == [0] * 14
    assert len(t.key_data_words(bytes(64))) == 16
    # hce_key_policy_t: {rsvd[1:0], kmac256, kmac128, hmac_sha512, hmac_sha256, rsvd_lo,
    # sideband}
    assert (t.POL_SIDEBAND, t.POL_HMAC_SHA256, t.POL_HMAC_SHA512, t.POL_KMAC128,
            t.POL_KMAC256) == (1, 4, 8, 16, 32)
    assert t.policy_needed(t.OP_HMAC, "sha224") == t.POL_HMAC_SHA256
    assert t.policy_needed(t.OP_HMAC, "sha512_224") == t.POL_HMAC_SHA512
    assert t.policy_needed(t.OP_KMAC, "cshake256") == t.POL_KMAC256


# ------------------------------------------------------------------------------------------------
# Key store
# ------------------------------------------------------------------------------------------------
def test_key_store_load_zeroize_generation():
    ks = t.HceKeyStore(4)
    assert ks.status_bits() == 0 and ks.pending_bits() == 0
    assert ks.check(0, t.OP_HMAC, "sha256") == t.ST_KEY_EMPTY
    assert ks.load(0, b"k" * 10, t.POL_ALL) == "done"
    g0 = ks.slots[0].gen
    assert ks.status_bits() == 1 and ks.slots[0].length == 10
    assert ks.zeroize(0) == "done" and ks.slots[0].gen == (g0 + 1) & 0xFF
    assert ks.status_bits() == 0 and ks.slots[0].key == b"" and ks.slots[0].policy == 0
    assert ks.load(4, b"x", t.POL_ALL) == "dropped"
    # a zeroize of an empty slot bumps the generation as well
    assert ks.zeroize(2) == "done" and ks.slots[2].gen == 1
    for _ in range(300):
        ks.load(1, b"a", t.POL_ALL)
    assert ks.slots[1].gen == 300 & 0xFF
    ks.reset()
    assert ks.status_bits() == 0 and ks.slots[1].gen == 0


@pytest.mark.parametrize("op,alg,bit", [
    (t.OP_HMAC, "sha224", t.POL_HMAC_SHA256), (t.OP_HMAC, "sha256", t.POL_HMAC_SHA256),
    (t.OP_HMAC, "sha384", t.POL_HMAC_SHA512), (t.OP_HMAC, "sha512", t.POL_HMAC_SHA512),
    (t.OP_HMAC, "sha512_224", t.POL_HMAC_SHA512), (t.OP_HMAC, "sha512_256", t.POL_HMAC_SHA512),
    (t.OP_KMAC, "cshake128", t.POL_KMAC128), (t.OP_KMAC, "cshake256", t.POL_KMAC256)])
def test_key_store_policy_bits(op, alg, bit):
    ks = t.HceKeyStore(2)
    ks.load(0, b"key", bit | t.POL_SIDEBAND)
    assert ks.check(0, op, alg) == t.ST_OK
    ks.load(0, b"key", t.POL_ALL & ~bit)
    assert ks.check(0, op, alg) == t.ST_KEY_POLICY
    ks.load(0, b"key", t.POL_SIDEBAND)
    assert ks.check(0, op, alg) == t.ST_KEY_POLICY


def test_key_store_pending_and_holders():
    ks = t.HceKeyStore(2)
    ks.load(1, b"old", t.POL_ALL)
    st, gen = ks.acquire(1, t.OP_KMAC, "cshake128", (0, 0))
    assert st == t.ST_OK
    assert ks.acquire(1, t.OP_HMAC, "sha256", (1, 0))[0] == t.ST_OK
    # a zeroize with holders is pending: ACQUIRE answers KEY_ZEROIZED, the holders are killed
    assert ks.zeroize(1) == "pending"
    assert ks.pending_bits() == 2 and ks.status_bits() == 2 and ks.killed(1)
    assert ks.check(1, t.OP_KMAC, "cshake128") == t.ST_KEY_ZEROIZED
    # a load behind it waits too, in order
    assert ks.load(1, b"new", t.POL_KMAC128) == "pending"
    ks.release(1, (0, 0))
    assert ks.pending_bits() == 2 and ks.slots[1].key == b"old"
    ks.release(1, (1, 0))
    assert ks.pending_bits() == 0 and ks.slots[1].key == b"new"
    assert ks.slots[1].gen == (gen + 2) & 0xFF
    # ACQUIRE order: valid, pending, policy
    ks.zeroize(1)
    assert ks.check(1, t.OP_HMAC, "sha256") == t.ST_KEY_EMPTY
    ks.load(1, b"k", t.POL_HMAC_SHA512)
    ks.acquire(1, t.OP_HMAC, "sha512", "h")
    ks.zeroize(1)
    assert ks.check(1, t.OP_HMAC, "sha256") == t.ST_KEY_ZEROIZED   # before the policy


def test_key_store_ecc():
    ks = t.HceKeyStore(2)
    ks.load(0, bytes(64), t.POL_ALL)
    ks.flip(0, double=False)
    assert ks.fetch(0) == t.ST_OK and ks.fetch(0) == t.ST_OK and ks.corrected == 2
    ks.load(0, bytes(64), t.POL_ALL)   # the load writes every word again
    assert ks.fetch(0) == t.ST_OK and ks.corrected == 2
    ks.flip(0, double=True)
    gen = ks.slots[0].gen
    assert ks.fetch(0) == t.ST_KEY_ECC and ks.uncorrectable == 1
    assert not ks.slots[0].valid and ks.slots[0].gen == gen + 1 and ks.status_bits() == 0
    assert ks.check(0, t.OP_HMAC, "sha256") == t.ST_KEY_EMPTY
    assert t.mac_fetches(t.OP_HMAC, "one_shot") == 2 and t.mac_fetches(t.OP_KMAC, "last") == 0


# ------------------------------------------------------------------------------------------------
# Prediction of HMAC and KMAC descriptors
# ------------------------------------------------------------------------------------------------
def make_mem(size=1 << 16, seed=1):
    rng = random.Random(seed)
    mem = bytearray(rng.randbytes(size))
    return mem, (lambda a, n: mem[a:a + n])


def mac_model(sessions=True):
    model = t.HceTlm(CFG, unsupported_ops=(t.OP_CHAIN, t.OP_TREE), sessions_supported=sessions)
    model.queues[0].configure(0x10000, 0x20000, 4, 4, halt_policy=False, weight=1)
    return model


def mac_desc(op, alg, key_slot, flags=t.FLAG_FIRST | t.FLAG_LAST, src=0x100, length=0,
             out_len=0, aux=0, s_len=0, ctx_slot=0, xof=False):
    return t.HceDescriptor(op=op, alg=t.ALG_CODE[alg], flags=flags | (t.FLAG_XOF if xof else 0),
                           key_slot=key_slot, ctx_slot=ctx_slot, src_addr=src, src_len=length,
                           dst_addr=0xF000, out_len=out_len, aux_addr=aux, aux_len1=s_len,
                           tag=0x1234)


def test_predict_hmac_one_shot():
    mem, rd = make_mem(seed=5)
    model = mac_model()
    key = bytes(mem[0x8000:0x8000 + 40])
    model.keys.load(3, key, t.POL_HMAC_SHA256 | t.POL_HMAC_SHA512)
    for alg in SHA2:
        for out_len in (0, 1, t.DIGEST_BYTES[alg]):
            exp = model.predict(0, 0, mac_desc(t.OP_HMAC, alg, 3, length=300, out_len=out_len),
                                rd)
            assert exp.status == t.ST_OK and exp.op == t.OP_HMAC and exp.mac_key == key
            want = ref_hmac(alg, key, bytes(mem[0x100:0x100 + 300]), out_len)
            assert exp.out_data == want and exp.out_bytes == len(want) == exp.dst_len
    # out_len above the digest: DESC_INVALID (detail 11); key slot 16: detail 10
    exp = model.predict(0, 0, mac_desc(t.OP_HMAC, "sha256", 3, out_len=33), rd)
    assert exp.status == t.ST_DESC_INVALID and exp.detail == 11
    exp = model.predict(0, 0, mac_desc(t.OP_HMAC, "sha256", 16), rd)
    assert exp.status == t.ST_DESC_INVALID and exp.detail == 10
    exp = model.predict(0, 0, mac_desc(t.OP_HMAC, "sha3_256", 3), rd)
    assert exp.status == t.ST_DESC_INVALID and exp.detail == 7


def test_predict_kmac_one_shot_and_xof():
    mem, rd = make_mem(seed=6)
    model = mac_model()
    key = bytes(mem[0x9000:0x9000 + 7])
    model.keys.load(0, key, t.POL_KMAC128 | t.POL_KMAC256)
    msg = bytes(mem[0x100:0x100 + 500])
    s = bytes(mem[0x4000:0x4000 + 200])
    for alg in ("cshake128", "cshake256"):
        for out_len, xof in ((0, False), (1000, False), (77, True)):
            d = mac_desc(t.OP_KMAC, alg, 0, length=500, out_len=out_len, aux=0x4000,
                         s_len=200, xof=xof)
            exp = model.predict(0, 0, d, rd)
            assert exp.status == t.ST_OK
            assert exp.out_data == ref_kmac(alg, key, msg, s, out_len, xof)
            assert exp.out_bytes == (out_len or (32 if alg == "cshake128" else 64))


def test_predict_key_statuses():
    mem, rd = make_mem(seed=7)
    model = mac_model()
    d = mac_desc(t.OP_HMAC, "sha384", 1, length=10)
    exp = model.predict(0, 0, d, rd)
    assert exp.status == t.ST_KEY_EMPTY and exp.out_bytes == 0 and exp.out_data is None
    model.keys.load(1, b"k", t.POL_HMAC_SHA256 | t.POL_KMAC128 | t.POL_KMAC256)
    assert model.predict(0, 0, d, rd).status == t.ST_KEY_POLICY
    model.keys.acquire(1, t.OP_KMAC, "cshake128", "holder")
    model.keys.zeroize(1)
    assert model.predict(0, 0, d, rd).status == t.ST_KEY_ZEROIZED
    model.keys.release(1, "holder")
    assert model.predict(0, 0, d, rd).status == t.ST_KEY_EMPTY
    # a build without the MAC paths: UNSUPPORTED
    plain = t.HceTlm(CFG)
    assert plain.predict(0, 0, d, rd).status == t.ST_UNSUPPORTED
    # KEY_ECC on the first FETCH, the slot then empty
    model.keys.load(1, bytes(64), t.POL_ALL)
    model.keys.flip(1, double=True)
    assert model.predict(0, 0, d, rd).status == t.ST_KEY_ECC
    assert model.predict(0, 0, d, rd).status == t.ST_KEY_EMPTY
    # a single flip is corrected on both FETCHes of a one-shot HMAC
    model.keys.load(1, bytes(64), t.POL_ALL)
    model.keys.flip(1, double=False)
    assert model.predict(0, 0, d, rd).status == t.ST_OK and model.keys.corrected == 2


F, L, SQ = t.FLAG_FIRST, t.FLAG_LAST, t.FLAG_SQUEEZE


def _chunks(rng, bsz, n):
    return [rng.choice((0, 1, bsz - 1, bsz, bsz + 1, rng.randrange(3 * bsz))) for _ in range(n)]


@pytest.mark.parametrize("alg", list(SHA2) + ["cshake128", "cshake256"])
def test_predict_mac_sessions_equal_one_shot(alg):
    mem, rd = make_mem(seed=9)
    model = mac_model()
    op = t.OP_KMAC if alg.startswith("cshake") else t.OP_HMAC
    rng = random.Random(t.ALG_CODE[alg])
    bsz = t.BLOCK_BYTES[alg]
    for trial in range(4):
        slot, kslot = trial, 2 + trial
        key = rng.randbytes(rng.choice(KEY_LENS))
        model.keys.load(kslot, key, t.POL_ALL)
        xof = op == t.OP_KMAC and trial % 2 == 1
        s_len = rng.choice((0, 5, 200)) if op == t.OP_KMAC else 0
        s = bytes(mem[0x7000:0x7000 + s_len])
        cuts = _chunks(rng, bsz, rng.randint(2, 4))
        src, whole = 0x100, b""
        for i, c in enumerate(cuts):
            last = i == len(cuts) - 1
            flags = (F if i == 0 else 0) | (L if last else 0)
            out_len = rng.choice((0, 1, 20)) if last else 0
            if last and op == t.OP_KMAC:
                out_len = rng.choice((0, 1, bsz + 3))
            d = mac_desc(op, alg, kslot, flags, src, c, out_len, 0x7000 if i == 0 else 0,
                         s_len if i == 0 else 0, slot, xof)
            exp = model.predict(0, 0, d, rd)
            whole += bytes(mem[src:src + c])
            src += c + 3
            assert exp.status == t.ST_OK, t.STATUS_NAME[exp.status]
            if not last:
                assert exp.out_data == b"" and exp.out_bytes == 0 and exp.dst_len == 0
            elif op == t.OP_HMAC:
                assert exp.out_data == ref_hmac(alg, key, whole, out_len)
            else:
                assert exp.out_data == ref_kmac(alg, key, whole, s, out_len, xof)
        if xof:
            first_len = out_len or t.DIGEST_BYTES[alg]
            d = mac_desc(op, alg, kslot, SQ, out_len=bsz + 10, ctx_slot=slot, xof=True)
            exp = model.predict(0, 0, d, rd)
            stream = ref_kmac(alg, key, whole, s, first_len + bsz + 10, True)
            assert exp.status == t.ST_OK and exp.out_data == stream[first_len:]
            assert exp.xof_skip == first_len and exp.msg == whole


def test_predict_mac_session_key_checks():
    mem, rd = make_mem(seed=10)
    model = mac_model()
    model.keys.load(0, b"k0", t.POL_ALL)
    model.keys.load(1, b"k1", t.POL_ALL)
    first = mac_desc(t.OP_HMAC, "sha256", 0, F, length=70, ctx_slot=5)
    upd = mac_desc(t.OP_HMAC, "sha256", 0, 0, length=3, ctx_slot=5)
    assert model.predict(0, 0, first, rd).status == t.ST_OK
    assert model.ctx.slots[5].key_gen == model.keys.slots[0].gen
    # another key slot than the session's: CTX_INVALID, detail = context slot
    other = mac_desc(t.OP_HMAC, "sha256", 1, 0, length=3, ctx_slot=5)
    exp = model.predict(0, 0, other, rd)
    assert exp.status == t.ST_CTX_INVALID and exp.detail == 5
    # zeroize between the parts: KEY_EMPTY; reloaded (same bytes): CTX_INVALID (generation)
    model.keys.zeroize(0)
    assert model.predict(0, 0, upd, rd).status == t.ST_KEY_EMPTY
    model.keys.load(0, b"k0", t.POL_ALL)
    exp = model.predict(0, 0, upd, rd)
    assert exp.status == t.ST_CTX_INVALID and exp.detail == 5 and exp.out_data is None
    # HASH and HMAC sessions do not mix; a new FIRST starts over
    hash_upd = t.HceDescriptor(op=t.OP_HASH, alg=1, flags=0, ctx_slot=5, src_addr=0x100,
                               src_len=4, dst_addr=0xF000)
    model.sessions_supported = True
    assert model.predict(0, 0, first, rd).status == t.ST_OK
    assert model.predict(0, 0, hash_upd, rd).status == t.ST_CTX_INVALID
    # squeeze of a KMAC session that is not XOF: DESC_INVALID (flags)
    sq = mac_desc(t.OP_KMAC, "cshake128", 0, SQ, ctx_slot=6)
    assert model.predict(0, 0, sq, rd).status == t.ST_DESC_INVALID
    # sessions need the context store
    plain = mac_model(sessions=False)
    plain.keys.load(0, b"k", t.POL_ALL)
    assert plain.predict(0, 0, first, rd).status == t.ST_UNSUPPORTED
