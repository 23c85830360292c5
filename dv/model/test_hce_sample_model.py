"""Self-check of hce_sample_model: the SAMPLE job of the specification against the samplers as
FIPS 203 and FIPS 204 write them, and the parameter rules. Run: python3 -m pytest dv/model -q
"""

import random

import hce_sample_model as m


def test_sample_ntt_matches_fips203():
    rng = random.Random(203)
    for _ in range(20):
        seed = rng.randbytes(32) + bytes([rng.randrange(3), rng.randrange(3)])
        assert m.sample("shake128", seed, 12, 12, m.ML_KEM_Q, 256) == m.sample_ntt(seed)


def test_rej_ntt_poly_matches_fips204():
    rng = random.Random(204)
    for _ in range(20):
        seed = rng.randbytes(32) + bytes([rng.randrange(7), rng.randrange(6)])
        assert m.sample("shake128", seed, 24, 23, m.ML_DSA_Q, 256) == m.rej_ntt_poly(seed)


def test_rej_bounded_poly_matches_fips204():
    rng = random.Random(31)
    for _ in range(20):
        seed = rng.randbytes(64) + rng.randrange(1 << 16).to_bytes(2, "little")
        assert m.sample("shake256", seed, 4, 4, 15, 256, m.MAP_ETA2) == \
            m.rej_bounded_poly(seed, 2)
        assert m.sample("shake256", seed, 4, 4, 9, 256, m.MAP_ETA4) == \
            m.rej_bounded_poly(seed, 4)


def test_pack_twos_complement():
    assert m.pack([1, -1, -4], 2) == bytes([1, 0, 0xFF, 0xFF, 0xFC, 0xFF])
    assert m.pack([0x7FE001], 4) == bytes([0x01, 0xE0, 0x7F, 0x00])


def test_param_rules():
    assert not m.params_bad("shake128", 12, 12, 3329, 256, 2, m.MAP_NONE)
    assert not m.params_bad("shake128", 24, 23, m.ML_DSA_Q, 256, 4, m.MAP_NONE)
    assert not m.params_bad("shake256", 4, 4, 15, 256, 4, m.MAP_ETA2)
    assert not m.params_bad("shake256", 4, 4, 9, 256, 2, m.MAP_ETA4)
    assert m.params_bad("shake128", 24, 23, m.ML_DSA_Q, 256, 2, m.MAP_NONE)  # q > 2^16
    assert m.params_bad("shake128", 12, 13, 3329, 256, 2, m.MAP_NONE)  # w > g
    assert m.params_bad("shake128", 12, 12, 0, 256, 2, m.MAP_NONE)  # q = 0
    assert m.params_bad("shake128", 12, 12, 4097, 256, 2, m.MAP_NONE)  # q > 2^w
    assert m.params_bad("shake128", 12, 12, 3329, 0, 2, m.MAP_NONE)
    assert m.params_bad("shake128", 12, 12, 3329, 1025, 2, m.MAP_NONE)
    assert m.params_bad("shake128", 10, 10, 3, 256, 2, m.MAP_NONE)  # g not supported
    assert m.params_bad("shake128", 12, 12, 3329, 256, 3, m.MAP_NONE)  # 3-byte output
    assert m.params_bad("shake256", 4, 4, 9, 256, 2, m.MAP_ETA2)  # map needs q = 15
    assert m.params_bad("sha3_256", 12, 12, 3329, 256, 2, m.MAP_NONE)
    assert m.params_bad("shake128", 12, 12, 3329, 256, 2, 3)


def test_params_word_layout():
    w = m.params_word(12, 12, 3329, 256, 2)
    b = w.to_bytes(16, "little")
    assert b[0:2] == (256).to_bytes(2, "little") and b[2] == 12 and b[3] == 12
    assert b[4:8] == (3329).to_bytes(4, "little") and b[8] == 2 and b[9:] == bytes(7)
