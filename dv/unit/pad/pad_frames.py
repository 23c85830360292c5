"""Expected padded byte streams of the padding unit, written from the specifications.

Every function returns the bytes the unit must write into the block buffer for one job, in
message order (the concatenation of its blocks): FIPS 180-4 section 5.1 (Merkle-Damgard
padding with the 64-bit or 128-bit length), FIPS 202 sections 5.1 and 6 (sponge padding with
the domain suffix), SP 800-185 sections 2.3 (left_encode, right_encode, encode_string,
bytepad), 3.3 (cSHAKE prefix) and 4.3 (KMAC framing), FIPS 198-1 section 4 (HMAC key blocks).
Nothing here is taken from the design or from the reference model.
"""

SHA2_BLOCK = {
    "sha224": 64, "sha256": 64,
    "sha384": 128, "sha512": 128, "sha512_224": 128, "sha512_256": 128,
}
KECCAK_RATE = {
    "sha3_224": 144, "sha3_256": 136, "sha3_384": 104, "sha3_512": 72,
    "shake128": 168, "shake256": 136, "cshake128": 168, "cshake256": 136,
}
ALG_CODE = {
    "sha224": 0, "sha256": 1, "sha384": 2, "sha512": 3, "sha512_224": 4, "sha512_256": 5,
    "sha3_224": 8, "sha3_256": 9, "sha3_384": 10, "sha3_512": 11,
    "shake128": 12, "shake256": 13, "cshake128": 14, "cshake256": 15,
}
SHA2_ALGS = list(SHA2_BLOCK)
KECCAK_ALGS = list(KECCAK_RATE)


def is_sha2(alg):
    return alg in SHA2_BLOCK


def block_bytes(alg):
    return SHA2_BLOCK[alg] if is_sha2(alg) else KECCAK_RATE[alg]


# SP 800-185 section 2.3.1 and 2.3.2.
def left_encode(x):
    n = max(1, (x.bit_length() + 7) // 8)
    return bytes([n]) + x.to_bytes(n, "big")


def right_encode(x):
    n = max(1, (x.bit_length() + 7) // 8)
    return x.to_bytes(n, "big") + bytes([n])


def encode_string(s):
    return left_encode(8 * len(s)) + s


def bytepad(x, w):
    z = left_encode(w) + x
    return z + bytes((-len(z)) % w)


# FIPS 180-4 section 5.1.1 (SHA-224/256) and 5.1.2 (SHA-384/512 family): the stream is the
# bytes the unit writes (total_bytes counts those hashed before it into a midstate too).
def md_pad(alg, stream, total_bytes):
    b = SHA2_BLOCK[alg]
    len_bytes = 8 if b == 64 else 16
    out = bytearray(stream) + b"\x80"
    while len(out) % b != b - len_bytes:
        out.append(0)
    out += (8 * total_bytes).to_bytes(len_bytes, "big")
    return bytes(out)


# FIPS 202 section 6.1 (SHA-3: suffix bits 01), 6.2 (SHAKE: 1111) and SP 800-185 section 3.3
# (cSHAKE: 00), each followed by pad10*1 of section 5.1; the suffix byte below holds the
# domain bits and the first 1 of the padding.
SUFFIX_SHA3 = 0x06
SUFFIX_SHAKE = 0x1F
SUFFIX_CSHAKE = 0x04


def sponge_pad(rate, stream, suffix):
    q = rate - len(stream) % rate
    if q == 1:
        return bytes(stream) + bytes([suffix | 0x80])
    return bytes(stream) + bytes([suffix]) + bytes(q - 2) + b"\x80"


def keccak_suffix(alg, plain=False):
    if alg.startswith("sha3"):
        return SUFFIX_SHA3
    if alg.startswith("shake") or plain:
        return SUFFIX_SHAKE
    return SUFFIX_CSHAKE


# FIPS 198-1 section 4: K0 = K padded with zeros to the block size (no key here is longer than
# a block), K0 xor ipad / K0 xor opad.
def hmac_key_block(alg, key, pad_byte):
    b = SHA2_BLOCK[alg]
    k0 = key + bytes(b - len(key))
    return bytes(c ^ pad_byte for c in k0)


IPAD = 0x36
OPAD = 0x5C


def cshake_prefix(alg, n, s):
    """SP 800-185 section 3.3: bytepad(encode_string(N) || encode_string(S), rate)."""
    return bytepad(encode_string(n) + encode_string(s), KECCAK_RATE[alg])


def kmac_prefix(alg, key, s):
    """SP 800-185 section 4.3: the cSHAKE prefix with N = "KMAC", then
    bytepad(encode_string(K), rate) (the start of newX)."""
    rate = KECCAK_RATE[alg]
    return cshake_prefix(alg, b"KMAC", s) + bytepad(encode_string(key), rate)


def kmac_stream(alg, key, s, msg, l_bits):
    """The whole padded stream of a one-shot KMAC: prefixes, X, right_encode(L), cSHAKE
    padding."""
    rate = KECCAK_RATE[alg]
    body = kmac_prefix(alg, key, s) + msg + right_encode(l_bits)
    return sponge_pad(rate, body, SUFFIX_CSHAKE)
