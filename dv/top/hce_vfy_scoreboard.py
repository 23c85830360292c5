"""Scoreboard of the recompute option's kill tests: a verified job whose compare unit found a
mismatch after some output bursts had matched ends ST_FAULT with those bursts written
(doc/units/verify.rst, Compare unit: Mismatch). For such a job (expectation flag fault_prefix)
the destination must hold the first cpl.out_bytes bytes of the model's output (fault_good)
and nothing else, and the guard bytes around it must stay; every other job is checked as the
base scoreboard checks it."""

from __future__ import annotations

from hce_mem_agent import GUARD_BYTE
from hce_scoreboard import HceScoreboard

ST_FAULT = 0x12


class HceVfyScoreboard(HceScoreboard):

    def _check_memory(self, exp, cpl):
        if not getattr(exp, "fault_prefix", False) or cpl.status != ST_FAULT:
            super()._check_memory(exp, cpl)
            return
        ma = self.mem_agent
        dst, olen = self._check_guards(exp)
        got = ma.read(dst, olen)
        n = cpl.out_bytes
        good = exp.fault_good
        if n > olen or got[:n] != good[:n] or any(b != GUARD_BYTE for b in got[n:]):
            self.error(f"{exp.describe()}: ST_FAULT record counts {n} bytes; the destination "
                       f"does not hold exactly that prefix of the model's output")
