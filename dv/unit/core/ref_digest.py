"""Expected digests from hashlib and pycryptodome, independent of the reference model."""

import hashlib

from Crypto.Hash import cSHAKE128, cSHAKE256

HASHLIB = {
    "sha224": "sha224", "sha256": "sha256", "sha384": "sha384", "sha512": "sha512",
    "sha512_224": "sha512_224", "sha512_256": "sha512_256", "sha3_224": "sha3_224",
    "sha3_256": "sha3_256", "sha3_384": "sha3_384", "sha3_512": "sha3_512",
    "shake128": "shake_128", "shake256": "shake_256",
}


def library_digest(alg, msg, out_len, n=b"", s=b""):
    """out_len bytes of alg(msg): hashlib for SHA-2, SHA-3 and SHAKE, pycryptodome for cSHAKE
    (with N and S empty it is SHAKE)."""
    if alg in ("cshake128", "cshake256"):
        ctor = cSHAKE128 if alg == "cshake128" else cSHAKE256
        return ctor._new(msg, s, n).read(out_len)
    h = hashlib.new(HASHLIB[alg], msg)
    if alg.startswith("shake"):
        return h.digest(out_len)
    return h.digest()[:out_len]
