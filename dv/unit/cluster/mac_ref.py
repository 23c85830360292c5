"""Expected MACs from independent implementations: HMAC-SHA2 from Python's hmac module over
hashlib, KMAC128/256 from pycryptodome. KMACXOF (which pycryptodome does not offer) is built as
SP 800-185 section 4.3 defines it from the reference model's cSHAKE; the same construction
with L = 8 out_len is checked against pycryptodome's KMAC on every call, so the construction
itself is tested (for the key and output lengths pycryptodome accepts)."""

import hashlib
import hmac

import hce_hash_model as model
from Crypto.Hash import KMAC128, KMAC256
from hce_codes import OP_HMAC

HMAC_HASH = {
    "sha224": hashlib.sha224, "sha256": hashlib.sha256, "sha384": hashlib.sha384,
    "sha512": hashlib.sha512,
    "sha512_224": lambda *a: hashlib.new("sha512_224", *a),
    "sha512_256": lambda *a: hashlib.new("sha512_256", *a),
}


def _bytepad(x, w):
    z = model.left_encode(w) + x
    return z + bytes(-len(z) % w)


def kmac_model(alg, key, msg, out_len, s, xof):
    """KMAC / KMACXOF of SP 800-185 section 4.3 from the model's cSHAKE."""
    rate = model.rate_bytes(alg)
    enc_key = model.left_encode(8 * len(key)) + key
    x = _bytepad(enc_key, rate) + msg + model.right_encode(0 if xof else 8 * out_len)
    return model.digest(alg, x, out_len, b"KMAC", s)


def mac_digest(op, alg, key, msg, out_len, s=b"", xof=False):
    if op == OP_HMAC:
        return hmac.new(key, msg, HMAC_HASH[alg]).digest()[:out_len]
    ref = kmac_model(alg, key, msg, out_len, s, False)
    ctor = KMAC128 if alg == "cshake128" else KMAC256
    try:
        lib = ctor.new(key=key, mac_len=out_len, custom=s, data=msg).digest()
    except ValueError:
        lib = None  # pycryptodome takes keys of at least 16 (KMAC128) / 32 bytes only
    if lib is not None and lib != ref:
        raise AssertionError(f"KMAC construction and pycryptodome disagree ({alg})")
    if xof:
        return kmac_model(alg, key, msg, out_len, s, True)
    return lib if lib is not None else ref
