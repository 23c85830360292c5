"""One job of the chain sequencer: its descriptor fields and the expected pass descriptors,
message streams and feedback words, from chain_model (the contract)."""

import hce_hash_model as model
from chain_model import CTR_UNUSED, chain_messages, pack_params, step_output
from hce_codes import ALG_CODE, OP_CHAIN, OP_HMAC

PASS_INIT_RESTORE = 1
PASS_INIT_MID = 2


def max_template(alg):
    """Longest template with its padding in one block (decode rule)."""
    if model.is_keccak(alg):
        return model.rate_bytes(alg) - 1
    return model.block_bytes(alg) - (9 if model.sha2_word_bits(alg) == 32 else 17)


class CtsJob:
    def __init__(self, job_id, alg, tmpl=None, params=None, prefix=b"", op=OP_CHAIN,
                 digest=None):
        self.job_id = job_id % 16
        self.alg = alg
        self.op = op
        self.digest_bytes = model.digest_bytes(alg)
        self.block_bytes = model.block_bytes(alg) if not model.is_keccak(alg) else \
            model.rate_bytes(alg)
        self.keccak = model.is_keccak(alg)
        if op == OP_HMAC:
            # Outer-pass message: the inner digest, streamed once; no template, no pass.
            self.tmpl = b""
            self.p = None
            self.msgs = [digest]
            self.fbs = [digest]
            self.steps = 0
        else:
            self.tmpl = tmpl
            self.p = dict(params)
            self.steps = self.p["steps"]
            self.msgs, self.fbs = chain_messages(alg, prefix, tmpl, self.p, self.digest_bytes)
            self.outs = [step_output(alg, prefix, m, self.digest_bytes) for m in self.msgs]

    @property
    def direct(self):
        """CHAIN (contract: direct feedback, every algorithm): only pass 0 has a message;
        passes 1.. are bb_patch passes whose block the core patches from the previous step's
        output."""
        return self.op == OP_CHAIN

    @property
    def hmac(self):
        return self.op == OP_HMAC

    def fields(self):
        return {
            "op": self.op,
            "alg": ALG_CODE[self.alg],
            "id": self.job_id,
            "tmpl_len": len(self.tmpl),
            "params": pack_params(self.p) if self.p else 0,
            "out_len": self.digest_bytes,
            "digest_bytes": self.digest_bytes,
            "block_bytes": self.block_bytes,
        }

    def expected_pass(self, i):
        # every step after the first starts from the core's midstate store (SHA-2 and Keccak)
        init = PASS_INIT_RESTORE if i == 0 else PASS_INIT_MID
        return {"init": init, "last": int(i == self.steps - 1), "fb_bytes": self.p["fb_len"],
                "msg_len": len(self.tmpl), "bb_patch": int(self.direct and i > 0),
                "bb_fb": int(self.direct and i < self.steps - 1)}

    def template_words(self):
        out = []
        for off in range(0, len(self.tmpl), 8):
            chunk = self.tmpl[off:off + 8]
            out.append({"data": int.from_bytes(chunk, "little"), "nbytes": len(chunk),
                        "last": int(off + 8 >= len(self.tmpl))})
        return out

    def describe(self):
        if self.hmac:
            return f"HMAC {self.alg} digest {self.digest_bytes}"
        p = self.p
        return (f"CHAIN {self.alg} tmpl {len(self.tmpl)} steps {p['steps']} ctr {p['ctr_start']:#x}"
                f" w{p['ctr_width']} @{p['ctr_off0']},{p['ctr_off1']} fb {p['fb_len']}"
                f"@{p['fb_off']}")


def random_params(rng, alg, tmpl_len, steps=None, ctr_width=None, two_ctr=None, fb_off=None,
                  fb_len=None):
    """Descriptor parameters that pass the decode for a template of tmpl_len bytes."""
    w = ctr_width if ctr_width is not None else rng.randint(1, min(4, tmpl_len))
    off0 = rng.randrange(0, tmpl_len - w + 1)
    if two_ctr is None:
        two_ctr = rng.random() < 0.5
    off1 = rng.randrange(0, tmpl_len - w + 1) if two_ctr else CTR_UNUSED
    if fb_len is None:
        fb_len = rng.randint(1, min(model.digest_bytes(alg), tmpl_len))
    if fb_off is None:
        fb_off = rng.randrange(0, tmpl_len - fb_len + 1)
    if steps is None:
        steps = rng.choice((1, 2, 3, rng.randint(4, 20), rng.randint(4, 20)))
    wrap = (1 << (8 * w))
    ctr_start = rng.choice((0, 1, wrap - 1, wrap - 2, rng.randrange(1 << 32)))
    ctr_start = rng.choice((ctr_start, ctr_start | rng.randrange(1 << 32)))
    return {"steps": steps, "ctr_start": ctr_start & 0xFFFFFFFF, "ctr_width": w,
            "ctr_off0": off0, "ctr_off1": off1, "fb_off": fb_off, "fb_len": fb_len}


def random_job(rng, job_id, alg, tmpl_len=None, **kw):
    if tmpl_len is None:
        tmpl_len = rng.choice((1, 2, 7, 8, 9, max_template(alg),
                               rng.randint(1, max_template(alg))))
    prefix = rng.randbytes(model.block_bytes(alg) * rng.randrange(0, 3)) if not \
        model.is_keccak(alg) else rng.randbytes(model.rate_bytes(alg) * rng.randrange(0, 2))
    return CtsJob(job_id, alg, rng.randbytes(tmpl_len), random_params(rng, alg, tmpl_len, **kw),
                  prefix)
