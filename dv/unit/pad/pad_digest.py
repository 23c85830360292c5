"""Digests of the blocks the padding unit wrote, by the reference model's compression
functions (dv/model), against independent implementations: hashlib, hmac (FIPS 198-1),
pycryptodome's cSHAKE and KMAC. A digest mismatch with a matching byte stream would mean the
expected framing itself is wrong, so both checks run on every job that has a digest."""

import hashlib
import hmac

import hce_hash_model as model
from Crypto.Hash import KMAC128, KMAC256, cSHAKE128, cSHAKE256

from pad_frames import KECCAK_RATE, bytepad, encode_string, right_encode

HASHLIB_NAME = {
    "sha224": "sha224", "sha256": "sha256", "sha384": "sha384", "sha512": "sha512",
    "sha512_224": "sha512_224", "sha512_256": "sha512_256",
}


def sha2_blocks_state(alg, blocks, state=None):
    st = model.sha2_iv(alg) if state is None else list(state)
    for blk in blocks:
        st = model.sha2_compress(alg, st, blk)
    return st


def sha2_blocks_digest(alg, blocks, state=None):
    return model.sha2_finish(alg, sha2_blocks_state(alg, blocks, state))


def sha2_reference(alg, data):
    return hashlib.new(HASHLIB_NAME[alg], data).digest()


def hmac_reference(alg, key, msg):
    return hmac.new(key, msg, HASHLIB_NAME[alg]).digest()


def keccak_blocks_output(alg, blocks, out_len):
    state = model.keccak_absorb([0] * 25, blocks)
    return model.keccak_squeeze(state, KECCAK_RATE[alg], out_len)


def keccak_reference(alg, msg, out_len, n=b"", s=b""):
    if alg.startswith("sha3"):
        return hashlib.new(alg, msg).digest()
    if alg.startswith("shake"):
        return hashlib.new(alg, msg).digest(out_len)
    mod = cSHAKE128 if alg == "cshake128" else cSHAKE256
    # pycryptodome's cSHAKE with a function name N (its KMAC uses the same entry point)
    return mod._new(msg, s, n).read(out_len)


def kmac_reference(alg, key, msg, s, l_bits, out_len):
    """KMAC of SP 800-185 section 4.3: pycryptodome's KMAC where it accepts the parameters
    (KMAC128 keys of 16 bytes or more, KMAC256 keys of 32 or more, L = 8 * out_len with
    out_len >= 8), else its cSHAKE with
    N = "KMAC" over newX = bytepad(encode_string(K), rate) || X || right_encode(L)."""
    min_key = 16 if alg == "cshake128" else 32
    if len(key) >= min_key and l_bits == 8 * out_len and out_len >= 8:
        mod = KMAC128 if alg == "cshake128" else KMAC256
        return mod.new(key=key, data=msg, mac_len=out_len, custom=s).digest()
    new_x = bytepad(encode_string(key), KECCAK_RATE[alg]) + msg + right_encode(l_bits)
    return keccak_reference(alg, new_x, out_len, n=b"KMAC", s=s)


def split_blocks(stream, size):
    return [stream[i:i + size] for i in range(0, len(stream), size)]
