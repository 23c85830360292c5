"""Sequence of one multi-part HMAC or KMAC session: the parts of HceSeqSession (FIRST, updates,
LAST, and SQUEEZE parts of a KMACXOF session) as HMAC or KMAC jobs on one key slot. A KMAC
session's customization string S is read by its FIRST part (N stays empty); every part of a
KMACXOF session carries the xof flag."""

from __future__ import annotations

import hce_tlm as tlm
from hce_job_item import HceJobItem
from hce_seq_session import HceSeqSession, HceSessionPart


class HceSeqMacSession(HceSeqSession):

    def __init__(self, name="hce_seq_mac_session", op=tlm.OP_HMAC, key_slot=0, xof=False,
                 **kw):
        super().__init__(name, **kw)
        self.op = op
        self.key_slot = key_slot
        self.xof = xof

    def make_item(self, i: int, p: HceSessionPart) -> HceJobItem:
        it = super().make_item(i, p)
        it.op = self.op
        it.key_slot = self.key_slot
        it.xof = self.xof
        it.n = b""
        if self.op != tlm.OP_KMAC:   # HMAC has no customization string
            it.s = b""
        return it
