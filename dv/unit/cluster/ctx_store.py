"""Behavioural context store on the cluster's context port, written from the interface
contract (doc/interfaces.rst, "Context store ports"): requests are valid/ready with random
ready backpressure; a WRITE changes the word when it is accepted and set_valid makes the slot
valid; INVAL clears the valid bit; each READ is answered once, in request order, after a
random delay, with the word and the slot's valid bit as they were when the READ was accepted
(so a WRITE accepted earlier is visible). Injected double-bit errors (slot, word) answer with
uncorr set and invalidate the slot, as the store does. Every request is logged for the tests
(cycle, op, slot, widx, set_valid, data)."""

from hce_codes import CTX_OP_INVAL, CTX_OP_READ, CTX_OP_WRITE, CTX_W_USED
from tb_cycle_loop import reader

SLOTS = 64
WORDS = 64


class CtxStore:
    def __init__(self, env, rng, ready_prob=0.8, max_delay=6):
        self.env = env
        self.loop = env.loop
        self.dut = dut = env.dut
        self.rng = rng
        self.ready_prob = ready_prob
        self.max_delay = max_delay
        self.valid = [False] * SLOTS
        self.words = [[0] * WORDS for _ in range(SLOTS)]
        self.uncorr = set()  # (slot, widx) answered with uncorr once read
        self.log = []
        self.offers = []  # (cycle, op, slot) of every cycle with a request offered
        self.queue = []  # (due cycle, rdata, slot_valid, uncorr)
        self.last_activity = 0
        self._ready = None
        self._rsp_on = False
        self.r_valid = reader(dut.ctx_req_valid_o)
        self.r_op = reader(dut.ctx_req_op_o)
        self.r_slot = reader(dut.ctx_req_slot_o)
        self.r_widx = reader(dut.ctx_req_widx_o)
        self.r_setv = reader(dut.ctx_req_set_valid_o)
        self.r_wdata = reader(dut.ctx_req_wdata_o)

    def reset(self):
        self.queue = []
        self._set_ready(0)
        self.dut.ctx_rsp_valid_i.value = 0
        self._rsp_on = False

    def _set_ready(self, val):
        if self._ready != val:
            self.dut.ctx_req_ready_i.value = val
            self._ready = val

    def drive(self, cycle):
        p = self.ready_prob
        self._set_ready(1 if p >= 1.0 or self.rng.random() < p else 0)
        dut = self.dut
        if self.queue and self.queue[0][0] <= cycle:
            _, data, sv, unc = self.queue.pop(0)
            dut.ctx_rsp_valid_i.value = 1
            dut.ctx_rsp_rdata_i.value = data
            dut.ctx_rsp_slot_valid_i.value = int(sv)
            dut.ctx_rsp_uncorr_i.value = int(unc)
            dut.ctx_rsp_corr_i.value = 0
            self._rsp_on = True
        elif self._rsp_on:
            dut.ctx_rsp_valid_i.value = 0
            dut.ctx_rsp_rdata_i.value = self.rng.getrandbits(64)  # no meaning without valid
            self._rsp_on = False

    def sample(self, cycle):
        if self.r_valid():
            self.offers.append((cycle, self.r_op(), self.r_slot()))
        if not (self._ready and self.r_valid()):
            return
        self.last_activity = cycle
        op = self.r_op()
        slot = self.r_slot()
        widx = self.r_widx()
        setv = self.r_setv()
        data = self.r_wdata()
        self.log.append((cycle, op, slot, widx, setv, data))
        if widx >= CTX_W_USED:
            self.loop.error(f"context request to word {widx} of slot {slot}, beyond the layout")
        if op == CTX_OP_WRITE:
            self.words[slot][widx] = data
            if setv:
                self.valid[slot] = True
        elif op == CTX_OP_READ:
            unc = (slot, widx) in self.uncorr
            sv = self.valid[slot]
            if unc:
                self.uncorr.discard((slot, widx))
                self.valid[slot] = False
            # In order: never earlier than the response before it.
            due = cycle + 1 + self.rng.randrange(self.max_delay + 1)
            if self.queue:
                due = max(due, self.queue[-1][0] + 1)
            self.queue.append((due, self.words[slot][widx], sv, unc))
        elif op == CTX_OP_INVAL:
            self.valid[slot] = False
        else:
            self.loop.error(f"context request with op {op}")

    def idle(self):
        return not self.queue

    def writes_to(self, slot, since=0):
        return [e for e in self.log if e[2] == slot and e[1] == CTX_OP_WRITE and e[0] >= since]
