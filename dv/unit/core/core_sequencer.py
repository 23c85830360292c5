"""Core-side program executor: runs an ordered list of steps on the core's command, block-buffer,
abort, parity-injection and state save/restore ports, one step at a time.

Steps (tuples):
  ("bb", idx, half_mask, data[, data1])  one block-buffer word write (one cycle); data1:
                                      share 1 of the word (masked Keccak, default 0)
  ("cmd", op, lane_mask, alg_code[, mid[, masked]])  one core command, held until
                                      cmd_ready_o (mid: CORE_INIT from the midstate register;
                                      masked: the job's masked flag)
  ("wait_taken", count)               wait until bb_taken_o has pulsed `count` times since reset
  ("wait_idle",)                      wait until busy_o is low
  ("delay", cycles)
  ("abort", mask)                     abort_i = mask for one cycle
  ("inj", dbl, bit_a, bit_b)          par_inj_i.arm high for one cycle (during rounds)
  ("shr_inj", dbl, bit_a, bit_b)      shr_inj_i.arm high for one cycle (share bank 1, masked
                                      Keccak)
  ("st_rd", idx, callback)            read the save port; callback(data) one cycle later
  ("st_rd_bb", idx, half, callback)   read a block-buffer word or pair (st_rd_bb_i)
  ("st_chk", mask)                    st_chk_i = mask for one cycle (Keccak save check)
  ("st_wr", idx, half_mask, data[, mid])  one save-port write (mid: st_wr_mid_i, the
                                      midstate register M is written too)
  ("st_wr_inj", idx, data, bit)       a both-halves save-port write of lane idx with
                                      par_inj_i armed in the same cycle (flip of bit)
  ("st_wr_mid_inj", idx, mask, data, dbl, bit)  a midstate restore write (st_wr_mid_i) with
                                      mid_inj_i armed for word idx, data bit bit (and bit ^ 32
                                      with dbl) in the same cycle
  ("call", fn)                        fn(cycle), e.g. push a squeeze command or mark a time
  ("sinj", arm, dbl, bit_a, bit_b)    silent-fault injection inputs, held until the next
                                      "sinj" step (no cycle of its own)
"""

from collections import deque


class CoreSequencer:
    def __init__(self, loop, dut, rng, cmd_gap_prob=0.0):
        self.loop = loop
        self.dut = dut
        self.rng = rng
        self.cmd_gap_prob = cmd_gap_prob
        self.steps = deque()
        self.cur = None
        self.taken_count = 0
        self.taken_cycles = []
        self.cmd_accept_cycles = []
        self.block_cmd_cycles = []
        self.pending_rd = []
        self.rd_issued = 0
        self.rd_done = 0
        self.inj_fire_cycles = []
        self.abort_cycles = []
        self._cmd_valid = 0
        self._last = {}
        self._pend = {}

    def _w(self, sig, val):
        """Stage a signal value; _flush() writes only the values that changed (each write
        costs a simulator call)."""
        self._pend[id(sig)] = (sig, val)

    def _flush(self):
        for key, (sig, val) in self._pend.items():
            if self._last.get(key) != val:
                sig.value = val
                self._last[key] = val
        self._pend = {}

    # ---- program -------------------------------------------------------------------------------
    def add(self, step):
        self.steps.append(step)

    def idle(self):
        return self.cur is None and not self.steps and not self.pending_rd

    # ---- loop hooks ----------------------------------------------------------------------------
    def reset(self):
        self.steps.clear()
        self.cur = None
        self.taken_count = 0
        self.pending_rd = []
        dut = self.dut
        self._w(dut.core_cmd_valid_i, 0)
        self._w(dut.bb_wr_valid_i, 0)
        self._w(dut.st_rd_en_i, 0)
        self._w(dut.st_rd_bb_i, 0)
        self._w(dut.st_chk_i, 0)
        self._w(dut.st_wr_en_i, 0)
        self._w(dut.abort_i, 0)
        self._w(dut.par_inj_arm_i, 0)
        self._w(dut.mid_inj_arm_i, 0)
        self._w(dut.sinj_arm_i, 0)
        self._w(dut.shr_inj_arm_i, 0)
        self._cmd_valid = 0
        self._flush()

    def drive(self, cycle):
        self._drive(cycle)
        self._flush()

    def _drive(self, cycle):
        dut = self.dut
        # One-cycle strobes from the previous cycle end here.
        self._w(dut.bb_wr_valid_i, 0)
        self._w(dut.st_rd_en_i, 0)
        self._w(dut.st_rd_bb_i, 0)
        self._w(dut.st_chk_i, 0)
        self._w(dut.st_wr_en_i, 0)
        self._w(dut.abort_i, 0)
        self._w(dut.par_inj_arm_i, 0)
        self._w(dut.mid_inj_arm_i, 0)
        self._w(dut.shr_inj_arm_i, 0)
        if not self._cmd_valid:
            self._w(dut.core_cmd_valid_i, 0)
        while True:
            if self.cur is None:
                if not self.steps:
                    break
                self.cur = self.steps.popleft()
            kind = self.cur[0]
            if kind == "bb":
                idx, mask, data = self.cur[1:4]
                data1 = self.cur[4] if len(self.cur) > 4 else 0
                self._w(dut.bb_wr_valid_i, 1)
                self._w(dut.bb_wr_idx_i, idx)
                self._w(dut.bb_wr_half_mask_i, mask)
                self._w(dut.bb_wr_data_i, data)
                self._w(dut.bb_wr_data1_i, data1)
                self.cur = None
                break
            if kind == "cmd":
                if not self._cmd_valid:
                    if self.cmd_gap_prob and self.rng.random() < self.cmd_gap_prob:
                        break
                    op, mask, alg = self.cur[1:4]
                    mid = self.cur[4] if len(self.cur) > 4 else 0
                    masked = self.cur[5] if len(self.cur) > 5 else 0
                    self._w(dut.core_cmd_mid_i, mid)
                    self._w(dut.core_cmd_masked_i, masked)
                    self._w(dut.core_cmd_op_i, op)
                    self._w(dut.core_cmd_lane_mask_i, mask)
                    self._w(dut.core_cmd_alg_i, alg)
                    self._w(dut.core_cmd_valid_i, 1)
                    self._cmd_valid = 1
                break  # completes in sample()
            if kind == "wait_taken":
                if self.taken_count >= self.cur[1]:
                    self.cur = None
                    continue
                break
            if kind == "wait_idle":
                break  # busy_o is evaluated in sample(), after this cycle's edge
            if kind == "delay":
                if self.cur[1] <= 0:
                    self.cur = None
                    continue
                self.cur = ("delay", self.cur[1] - 1)
                break
            if kind == "abort":
                self._w(dut.abort_i, self.cur[1])
                self.abort_cycles.append(cycle)
                self.cur = None
                break
            if kind == "inj":
                _, dbl, bit_a, bit_b = self.cur
                self._w(dut.par_inj_arm_i, 1)
                self._w(dut.par_inj_dbl_i, dbl)
                self._w(dut.par_inj_bit_a_i, bit_a)
                self._w(dut.par_inj_bit_b_i, bit_b)
                self.inj_fire_cycles.append(cycle)
                self.cur = None
                break
            if kind == "shr_inj":
                _, dbl, bit_a, bit_b = self.cur
                self._w(dut.shr_inj_arm_i, 1)
                self._w(dut.shr_inj_dbl_i, dbl)
                self._w(dut.shr_inj_bit_a_i, bit_a)
                self._w(dut.shr_inj_bit_b_i, bit_b)
                self.inj_fire_cycles.append(cycle)
                self.cur = None
                break
            if kind == "st_rd":
                _, idx, callback = self.cur
                self._w(dut.st_rd_en_i, 1)
                self._w(dut.st_rd_idx_i, idx)
                self.pending_rd.append((cycle + 1, callback))
                self.rd_issued += 1
                self.cur = None
                break
            if kind == "st_rd_bb":
                _, idx, half, callback = self.cur
                self._w(dut.st_rd_en_i, 1)
                self._w(dut.st_rd_bb_i, 1)
                self._w(dut.st_rd_idx_i, idx)
                self._w(dut.st_rd_half_i, half)
                self.pending_rd.append((cycle + 1, callback))
                self.rd_issued += 1
                self.cur = None
                break
            if kind == "st_chk":
                self._w(dut.st_chk_i, self.cur[1])
                self.cur = None
                break
            if kind == "st_wr_inj":
                _, idx, data, bit = self.cur
                self._w(dut.st_wr_en_i, 1)
                self._w(dut.st_wr_idx_i, idx)
                self._w(dut.st_wr_half_mask_i, 0b11)
                self._w(dut.st_wr_data_i, data)
                self._w(dut.par_inj_arm_i, 1)
                self._w(dut.par_inj_dbl_i, 0)
                self._w(dut.par_inj_bit_a_i, idx)
                self._w(dut.par_inj_bit_b_i, bit)
                self.inj_fire_cycles.append(cycle)
                self.cur = None
                break
            if kind == "st_wr_mid_inj":
                _, idx, mask, data, dbl, bit = self.cur
                self._w(dut.st_wr_en_i, 1)
                self._w(dut.st_wr_mid_i, 1)
                self._w(dut.st_wr_idx_i, idx)
                self._w(dut.st_wr_half_mask_i, mask)
                self._w(dut.st_wr_data_i, data)
                self._w(dut.mid_inj_arm_i, 1)
                self._w(dut.mid_inj_dbl_i, dbl)
                self._w(dut.mid_inj_bit_a_i, idx)
                self._w(dut.mid_inj_bit_b_i, bit)
                self.cur = None
                break
            if kind == "st_wr":
                idx, mask, data = self.cur[1:4]
                mid = self.cur[4] if len(self.cur) > 4 else 0
                self._w(dut.st_wr_en_i, 1)
                self._w(dut.st_wr_mid_i, mid)
                self._w(dut.st_wr_idx_i, idx)
                self._w(dut.st_wr_half_mask_i, mask)
                self._w(dut.st_wr_data_i, data)
                self.cur = None
                break
            if kind == "call":
                self.cur[1](cycle)
                self.cur = None
                continue
            if kind == "sinj":
                _, arm, dbl, bit_a, bit_b = self.cur
                self._w(dut.sinj_arm_i, arm)
                self._w(dut.sinj_dbl_i, dbl)
                self._w(dut.sinj_bit_a_i, bit_a)
                self._w(dut.sinj_bit_b_i, bit_b)
                self.cur = None
                continue
            raise ValueError(f"unknown step {self.cur}")

    def sample(self, cycle):
        dut = self.dut
        if self.cur is not None and self.cur[0] == "wait_idle" and not int(dut.busy_o.value):
            self.cur = None
        if int(dut.bb_taken_o.value):
            self.taken_count += 1
            self.taken_cycles.append(cycle)
        if self._cmd_valid and int(dut.core_cmd_ready_o.value):
            self.cmd_accept_cycles.append((cycle, self.cur[1]))
            if self.cur[1] == 1:
                self.block_cmd_cycles.append(cycle)
            self._cmd_valid = 0
            self.cur = None
        if self.pending_rd and self.pending_rd[0][0] == cycle:
            self.pending_rd.pop(0)[1](int(dut.st_rd_data_o.value))
            self.rd_done += 1
