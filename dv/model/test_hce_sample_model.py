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


def test_tlm_sample_validation_and_prediction():
    import hce_tlm as t
    tl = t.HceTlm(t.CONFIGS["datacenter_rot"], unsupported_ops=())
    sp = t.HceSampleParams(coef_count=256, group_bits=12, width_bits=12, modulus=3329,
                           coef_bytes=2)
    seed = bytes(range(34))
    mem = bytearray(4096)
    mem[0x100:0x100 + 34] = seed

    def desc(**kw):
        base = dict(op=t.OP_SAMPLE, alg=t.ALG_CODE["shake128"], flags=t.FLAG_FIRST | t.FLAG_LAST,
                    out_len=512, src_addr=0x100, src_len=34, dst_addr=0x800, params=sp.pack())
        base.update(kw)
        return t.HceDescriptor(**base)

    assert tl.invalid_detail(desc()) is None
    assert tl.invalid_detail(desc(alg=t.ALG_CODE["sha3_256"])) == tl.DETAIL_ALG_FOR_OP
    assert tl.invalid_detail(desc(flags=t.FLAG_FIRST)) == tl.DETAIL_FLAGS
    assert tl.invalid_detail(desc(out_len=510)) == tl.DETAIL_OUT_LEN
    assert tl.invalid_detail(desc(aux_len1=1)) == tl.DETAIL_OP_PARAMS
    bad = t.HceSampleParams(coef_count=256, group_bits=12, width_bits=13, modulus=3329,
                            coef_bytes=2)
    assert tl.invalid_detail(desc(params=bad.pack())) == tl.DETAIL_OP_PARAMS
    tl.sample_built = False
    assert tl.invalid_detail(desc()) == tl.DETAIL_OP
    tl.sample_built = True
    tl.queues[0].configure(0x10000, 0x20000, 4, 4, False, 1)
    exp = tl.predict(0, 0, desc(), lambda a, n: mem[a:a + n])
    assert exp.status == t.ST_OK and exp.out_data == m.pack(m.sample_ntt(seed), 2)
