"""Environment of the masked core bench (MASKED_KECCAK = 1): the core environment plus the PRNG
seed source, the reseed interval, the job's masked flag on its CORE_INIT and block-buffer words
written as two shares (share 1 drawn from its own generator, share 0 = word xor share 1)."""

import random

import hce_hash_model as model
from core_env import CoreEnv
from hce_codes import ALG_CODE, CORE_INIT
from tb_seed_source import SeedSource

M64 = (1 << 64) - 1


class MaskedCoreEnv(CoreEnv):
    def __init__(self, dut, seed, reseed_perms=0, seed_gap=0.0, share_seed=None, **kw):
        super().__init__(dut, seed, **kw)
        self.reseed_perms = reseed_perms
        self.seeds = self.loop.add(SeedSource(self.loop, dut, random.Random(seed + 7),
                                              seed_gap))
        self.share_rng = random.Random(seed + 11 if share_seed is None else share_seed)
        self.next_masked = True  # masked flag of the next Keccak CORE_INIT
        self._job_masked = 0  # the job being built is masked: its words go as two shares

    async def start(self):
        await super().start()
        self.dut.reseed_perms_i.value = self.reseed_perms

    def init(self, alg, mask, mid=0):
        masked = int(self.next_masked and model.is_keccak(alg))
        self._job_masked = masked
        self.seq.add(("cmd", CORE_INIT, mask, ALG_CODE[alg], mid, masked))

    def _bb(self, idx, mask, data):
        if self.bb_gap and self.rng.random() < self.bb_gap:
            self.seq.add(("delay", self.rng.randint(1, 3)))
        # An unmasked job reads share 0 only; the padding unit writes share 1 as zero.
        share1 = self.share_rng.getrandbits(64) if self._job_masked else 0
        self.seq.add(("bb", idx, mask, data ^ share1, share1))
        if mask == 0b11:
            self.bb_shadow[idx] = data
        else:
            self.bb_shadow[idx] = None

    def kmac_job(self, bits, key, msg, job_id, out_len=32, s=b"", xof=False):
        """KMAC128/256 (or KMACXOF) as the core runs it: cSHAKE with N = "KMAC" over
        bytepad(encode_string(K), rate) || X || right_encode(L). Returns the expected output,
        checked against pycryptodome's KMAC."""
        from Crypto.Hash import KMAC128, KMAC256

        alg = f"cshake{bits}"
        data = model.kmac_input(bits, key, msg, out_len, xof)
        exp = self.keccak_job(alg, data, job_id, out_len, b"KMAC", s)
        if not xof:
            ctor = KMAC128 if bits == 128 else KMAC256
            try:
                lib = ctor.new(key=key, data=msg, mac_len=out_len, custom=s).digest()
            except ValueError:
                # pycryptodome refuses short keys (below the security strength); the cSHAKE
                # check of keccak_job against pycryptodome's cSHAKE still applies.
                lib = exp
            if lib != exp:
                raise AssertionError(f"KMAC{bits} key {len(key)} B: model and pycryptodome "
                                     f"disagree")
        return exp
