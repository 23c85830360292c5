"""Scoreboard of the Abacus-HCE top-level testbench.

For every completion record that software pops it checks, against the reference model
(hce_tlm, whose digests come from hce_hash_model): tag, SQ index, status, output byte count
and reserved bits; then the destination buffer in memory: the expected output for OK jobs,
untouched for jobs that must write nothing, and the guard bytes around it in every case.
Independently of the model, every OK digest is recomputed with hashlib (SHA-2, SHA-3, SHAKE)
or pycryptodome (cSHAKE), every HMAC with cryptography and every KMAC with pycryptodome
(hce_mac_ref), and a sample of each is recomputed with the OpenSSL command line.
"""

from __future__ import annotations

import hashlib
import shutil
import subprocess
from collections import Counter
from typing import Dict, List

from Crypto.Hash import cSHAKE128, cSHAKE256
from pyuvm import uvm_component

import hce_sample_model as sm
import hce_tlm as tlm
from hce_mac_ref import openssl_check_macs, openssl_mac_cmd, reference_mac
from hce_mem_agent import GUARD_BYTE

OPENSSL_NAME = {
    "sha224": "sha224", "sha256": "sha256", "sha384": "sha384", "sha512": "sha512",
    "sha512_224": "sha512-224", "sha512_256": "sha512-256", "sha3_224": "sha3-224",
    "sha3_256": "sha3-256", "sha3_384": "sha3-384", "sha3_512": "sha3-512",
    "shake128": "shake128", "shake256": "shake256",
}


def reference_digest(alg: str, msg: bytes, out_len: int, n: bytes = b"", s: bytes = b""):
    """Digest from hashlib / pycryptodome (independent of the project's hash model)."""
    if alg.startswith("cshake"):
        if not n and not s:
            return hashlib.new("shake_" + alg[-3:], msg).digest(out_len)
        mod = cSHAKE128 if alg == "cshake128" else cSHAKE256
        return mod._new(msg, s, n).read(out_len)
    if alg.startswith("shake"):
        return hashlib.new("shake_" + alg[-3:], msg).digest(out_len)
    return hashlib.new(alg, msg).digest()[:out_len]


class HceScoreboard(uvm_component):
    """Collects expectations from the driver and checks completions as they are popped."""

    def build_phase(self):
        self.model = None
        self.mem_agent = None
        self.errors: List[str] = []
        self.live: Dict[tuple, tlm.HceExpect] = {}
        self.status_count = Counter()
        self.alg_count = Counter()
        self.ok_by_queue_alg = Counter()   # (queue, alg) -> OK digests checked
        self.checked_digests = 0
        self.openssl_samples = []
        self.openssl_per_alg = 2
        self.last_completion_cycle = 0
        self.completions = 0
        self.completion_log = []   # (q, sq_idx, status, cycle)
        self.error_completions = []  # (expectation, record) of every non-OK completion
        self.checked_macs = 0              # HMAC and KMAC outputs checked
        self.mac_samples = []              # (expectation, output) for `openssl mac`
        self.mac_sample_count = Counter()  # (op, alg) -> samples taken

    def attach(self, model, mem_agent):
        self.model = model
        self.mem_agent = mem_agent

    def expect(self, exp):
        self.live[(exp.queue, exp.sq_idx)] = exp

    def live_expectations(self):
        return self.live.values()

    def outstanding(self) -> int:
        return len(self.live)

    def error(self, msg: str):
        self.errors.append(msg)
        self.logger.error(msg)

    def drop_all(self):
        """After a reset: jobs in flight get no completion."""
        self.live.clear()

    def completion(self, q: int, cpl: tlm.HceCompletion, cycle: int):
        self.completions += 1
        self.last_completion_cycle = cycle
        self.completion_log.append((q, cpl.sq_idx, cpl.status, cycle))
        exp, errs = self.model.complete(q, cpl)
        if exp is None:
            for e in errs:
                self.error(e)
            return
        self.live.pop((q, cpl.sq_idx), None)
        if cpl.status != tlm.ST_OK:
            self.error_completions.append((exp, cpl))
        item = getattr(exp, "item", None)
        if item is not None:
            for rng in item.err_ranges:
                if rng in self.model.err_ranges:
                    self.model.err_ranges.remove(rng)
        self.status_count[tlm.STATUS_NAME.get(cpl.status, hex(cpl.status))] += 1
        for e in errs:
            self.error(f"{exp.describe()}: {e}  [{cpl}]")
        self._check_memory(exp, cpl)

    def _check_guards(self, exp):
        """The guard bytes around the job's destination are untouched; returns the
        destination's address and length."""
        ma = self.mem_agent
        lo = exp.dst_guard_lo
        dst = exp.dst_buf
        olen = exp.dst_guard_hi - exp.dst_guard_lo - 2 * (dst - lo)
        hi = exp.dst_guard_hi
        before = ma.read(lo, dst - lo)
        after = ma.read(dst + olen, hi - dst - olen)
        if any(b != GUARD_BYTE for b in before + after):
            self.error(f"{exp.describe()}: bytes around the destination were overwritten")
        return dst, olen

    def _check_memory(self, exp, cpl):
        ma = self.mem_agent
        dst, olen = self._check_guards(exp)
        got = ma.read(dst, olen)
        if exp.status == tlm.ST_OK and cpl.status == tlm.ST_OK and \
                getattr(exp, "session_part", "") in ("first", "update"):
            # a FIRST or update part writes no output, whatever destination it names
            self.alg_count[exp.alg] += 1
            if any(b != GUARD_BYTE for b in got):
                self.error(f"{exp.describe()}: a {exp.session_part} session part wrote its "
                           f"destination")
            return
        if exp.status == tlm.ST_OK and cpl.status == tlm.ST_OK:
            self.alg_count[exp.alg] += 1
            self.ok_by_queue_alg[(exp.queue, exp.alg)] += 1
            if got != exp.out_data:
                self.error(f"{exp.describe()}: output differs from the model: got "
                           f"{got.hex()} want {exp.out_data.hex()}")
            if getattr(exp, "op", tlm.OP_HASH) == tlm.OP_SAMPLE:
                # SAMPLE: the model's coefficients; for a standard's parameter set also the
                # standard's sampler as FIPS 203 / FIPS 204 write it
                self._check_sample_standard(exp, got)
                self.checked_digests += 1
                return
            steps = getattr(exp, "hash_steps", None)
            if steps is not None:
                # CHAIN and TREE: every step or node of the model against hashlib, and the
                # output against the model's last one (a single-leaf tree has no hash)
                self._check_hash_steps(exp, steps)
                self.checked_digests += 1
                return
            # a squeeze part's output is a slice of the session's one-shot XOF stream
            skip = getattr(exp, "xof_skip", 0)
            if getattr(exp, "op", tlm.OP_HASH) in (tlm.OP_HMAC, tlm.OP_KMAC):
                self.checked_digests += 1
                self.checked_macs += 1
                if got != reference_mac(exp, olen):
                    self.error(f"{exp.describe()}: MAC differs from cryptography/pycryptodome")
                key = (exp.op, exp.alg)
                if self.mac_sample_count[key] < self.openssl_per_alg and \
                        openssl_mac_cmd("openssl", exp, olen) is not None:
                    self.mac_sample_count[key] += 1
                    self.mac_samples.append((exp, got))
                return
            ref = reference_digest(exp.alg, exp.msg, skip + olen, exp.n, exp.s)[skip:]
            if getattr(exp, "silent_fault", False):
                # An unverified job that took a silent state fault (test_vfy_silent): the model's
                # wrong result is the expectation (checked above); the right digest must differ.
                if got == ref:
                    self.error(f"{exp.describe()}: the silent fault left the digest right")
                self.checked_digests += 1
                return
            if got != ref:
                self.error(f"{exp.describe()}: output differs from hashlib/pycryptodome")
            self.checked_digests += 1
            if exp.alg in OPENSSL_NAME and exp.out_bytes and not skip:
                if sum(1 for s in self.openssl_samples if s[0] == exp.alg) < \
                        self.openssl_per_alg:
                    self.openssl_samples.append((exp.alg, exp.msg, got))
        elif exp.status == tlm.ST_WRITE_BUS:
            pass  # partial writes inside the destination are allowed
        elif getattr(exp, "op", tlm.OP_HASH) == tlm.OP_SAMPLE and \
                cpl.status in (tlm.ST_ABORTED, tlm.ST_STATE_PARITY):
            # a killed SAMPLE job may have written a prefix of its coefficients, nothing else
            data = getattr(exp, "sample_data", b"") or b""
            k = 0
            while k < min(len(got), len(data)) and got[k] == data[k]:
                k += 1
            if any(b != GUARD_BYTE for b in got[k:]):
                self.error(f"{exp.describe()}: a SAMPLE job that ended "
                           f"{tlm.STATUS_NAME.get(cpl.status)} wrote more than a prefix of its "
                           f"coefficients ({k} bytes match)")
        elif getattr(exp, "aborted_in_engine", False):
            pass  # a job aborted while it ran may have written part of its output (model)
        else:
            if any(b != GUARD_BYTE for b in got):
                self.error(f"{exp.describe()}: destination written by a job that ended "
                           f"{tlm.STATUS_NAME.get(cpl.status)}")

    def _check_sample_standard(self, exp, got):
        sp = tlm.HceSampleParams.unpack(exp.desc.params)
        key = (exp.alg, sp.group_bits, sp.width_bits, sp.modulus, sp.coef_count, sp.coef_map)
        ref = None
        if key == ("shake128", 12, 12, sm.ML_KEM_Q, 256, sm.MAP_NONE):
            ref = sm.sample_ntt(exp.msg)
        elif key == ("shake128", 24, 23, sm.ML_DSA_Q, 256, sm.MAP_NONE):
            ref = sm.rej_ntt_poly(exp.msg)
        elif key in (("shake256", 4, 4, 15, 256, sm.MAP_ETA2), ("shake256", 4, 4, 9, 256,
                                                                sm.MAP_ETA4)):
            ref = sm.rej_bounded_poly(exp.msg, 2 if sp.coef_map == sm.MAP_ETA2 else 4)
        if ref is not None and got != sm.pack(ref, sp.coef_bytes):
            self.error(f"{exp.describe()}: coefficients differ from the standard's sampler")

    def _check_hash_steps(self, exp, steps):
        """Each hash of a CHAIN or TREE job recomputed with hashlib from the model's message
        (prefix || patched template); the last one is the job's output."""
        for i, (msg, nbytes, value) in enumerate(steps):
            if reference_digest(exp.alg, msg, nbytes) != value:
                self.error(f"{exp.describe()}: model step {i} differs from hashlib")
                return
        if steps and steps[-1][2][:len(exp.out_data)] != exp.out_data:
            self.error(f"{exp.describe()}: the model's output is not its last step's")

    def openssl_check(self) -> int:
        """Recompute the sampled digests with `openssl dgst`; returns the number checked."""
        exe = shutil.which("openssl")
        if exe is None:
            self.error("openssl command line not found: the OpenSSL digest check cannot run")
            return 0
        done = 0
        for alg, msg, got in self.openssl_samples:
            cmd = [exe, "dgst", "-" + OPENSSL_NAME[alg], "-binary"]
            if alg.startswith("shake"):
                cmd += ["-xoflen", str(len(got))]
            res = subprocess.run(cmd, input=msg, capture_output=True, check=False)
            if res.returncode != 0:
                self.error(f"openssl {' '.join(cmd[1:])} failed: {res.stderr.decode()[:200]}")
                continue
            if res.stdout[:len(got)] != got:
                self.error(f"{alg} len {len(msg)}: output differs from openssl dgst")
            done += 1
        return done + openssl_check_macs(self.mac_samples, self.error)

    def final_errors(self) -> List[str]:
        return list(self.errors)

    def report_phase(self):
        self.logger.info("completions %d, digests checked %d, status %s, algorithms %s",
                         self.completions, self.checked_digests, dict(self.status_count),
                         dict(self.alg_count))
