"""Environment of the padding-unit bench: drives starts, message words, key words, holds,
takes and restore writes, and captures the block-buffer writes into a model of the core's
block buffer (21 x 64 bits, two 32-bit halves). When a lane's block is ready the environment
takes it after a random delay and turns it back into message-order bytes (PadJob.blocks).

Checks made on every cycle: a ready only with a valid (word streams and key port), no write
into a lane's half after its block became ready and before the take, no write from a step
made while the lane was held (restore words excepted), block ready held until taken, the
final flag only on a job's last block, and the lane idle once its job is done.
"""

from collections import deque

from cocotb.triggers import RisingEdge

from pad_frames import KECCAK_RATE, SHA2_BLOCK
from tb_cycle_loop import reader

BB_WORDS = 21
PAIR_BASE = 24
RS_CNT_LO, RS_CNT_HI, RS_WORD, RS_TAIL = 0, 1, 2, 3
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1


class PadEnv:
    def __init__(self, dut, loop, rng, seq_gap=0.0, key_gap=0.0, hold_rate=0.0, take_max=3):
        self.dut = dut
        self.loop = loop
        self.rng = rng
        self.seq_gap = seq_gap
        self.key_gap = key_gap
        self.hold_rate = hold_rate
        self.take_max = take_max
        self.rd = {n: reader(getattr(dut, n)) for n in (
            "seq_ready_o", "key_ready_o", "bb_wr_valid_o", "bb_wr_idx_o", "bb_wr_half_mask_o",
            "bb_wr_data_o", "blk_ready_o", "blk_final_o", "idle_o",
            "sess0_cnt_o", "sess0_widx_o", "sess0_hold_n_o", "sess0_hold_o",
            "sess1_cnt_o", "sess1_widx_o", "sess1_hold_n_o", "sess1_hold_o")}
        self.seq_data = [dut.seq0_data_i, dut.seq1_data_i]
        self.seq_nbytes = [dut.seq0_nbytes_i, dut.seq1_nbytes_i]
        self.seq_last = [dut.seq0_last_i, dut.seq1_last_i]
        self.buf = [0] * BB_WORDS
        self.active = [None, None]
        self.done = [True, True]
        self.start_q = deque()
        self.seq_q = [deque(), deque()]
        self.seq_cur = [None, None]
        self.key_q = [deque(), deque()]
        self.key_cur = None
        self.key_rr = 0
        self.rs_q = deque()
        self.rs_word_prev = False
        self.rs_word_now = False
        self.taken_now = 0
        self.hold_force = [False, False]
        self.hold = [0, 0]
        self.hold_prev = [0, 0]
        self.take_at = [None, None]
        self.ready_cycle = [None, None]
        self.ready_final = [0, 0]
        self.flush_req = [False, False]
        self.start_cycle = [0, 0]
        self.dead = [False, False]  # flushed and not started since
        self.check_dead = False
        self.flushed_prev = [False, False]
        self.writes = 0

    # ------------------------------------------------------------------------------------------
    # Test-side API
    # ------------------------------------------------------------------------------------------
    def start(self, job):
        self.start_q.append(job)

    def restore(self, lane, kind, data=0, widx=0, nbytes=0, plain=0):
        self.rs_q.append((lane, kind, widx, nbytes, plain, data))

    def flush(self, lane):
        self.flush_req[lane] = True

    async def wait_done(self, job, max_cycles=100_000):
        await self.loop.wait_for(lambda: self.done[job.lane] and self.active[job.lane] is job,
                                 max_cycles, job.describe())
        # one more cycle: the lane must be idle with nothing of the job left
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        if not (self.rd["idle_o"]() >> job.lane) & 1:
            self.loop.error(f"{job.describe()}: lane not idle after its job")

    async def wait_restored(self, max_cycles=1000):
        await self.loop.wait_for(lambda: not self.rs_q, max_cycles, "restore writes")
        await RisingEdge(self.dut.clk_i)

    def sess(self, lane):
        p = f"sess{lane}_"
        return {k: self.rd[p + k + "_o"]() for k in ("cnt", "widx", "hold_n", "hold")}

    def partial_words(self, job, widx):
        """Pad words 0..widx-1 of the lane's partial block, in message order."""
        return [self._pad_word(job, i) for i in range(widx)]

    def clear_buffer(self):
        self.buf = [self.rng.getrandbits(64) for _ in range(BB_WORDS)]

    # ------------------------------------------------------------------------------------------
    # Block conversion (the core's buffer formats)
    # ------------------------------------------------------------------------------------------
    def _pad_word(self, job, i):
        """Pad word i (8 message bytes) of the lane's block, read back from the buffer."""
        if job.alg in SHA2_BLOCK:
            if SHA2_BLOCK[job.alg] == 64:
                sh = 32 * job.lane
                hi = (self.buf[2 * i] >> sh) & MASK32
                lo = (self.buf[2 * i + 1] >> sh) & MASK32
                return hi.to_bytes(4, "big") + lo.to_bytes(4, "big")
            return self.buf[i].to_bytes(8, "big")
        return self.buf[i].to_bytes(8, "little")

    def _block_bytes(self, job):
        n = (SHA2_BLOCK.get(job.alg) or KECCAK_RATE[job.alg]) // 8
        return b"".join(self._pad_word(job, i) for i in range(n))

    # ------------------------------------------------------------------------------------------
    # Cycle loop component
    # ------------------------------------------------------------------------------------------
    def reset(self):
        d = self.dut
        d.start_i.value = 0
        d.flush_i.value = 0
        d.taken_i.value = 0
        d.hold_i.value = 0
        d.seq_valid_i.value = 0
        d.key_valid_i.value = 0
        d.rs_valid_i.value = 0

    def drive(self, cycle):
        d = self.dut
        rng = self.rng
        # Start: one lane per cycle (the job port is shared)
        start = 0
        if self.start_q:
            job = self.start_q.popleft()
            for name, val in job.fields().items():
                getattr(d, name).value = val
            start = 1 << job.lane
            self.active[job.lane] = job
            self.done[job.lane] = False
            self.start_cycle[job.lane] = cycle
            self.dead[job.lane] = False
            self.seq_q[job.lane].extend(job.seq_words())
            self.key_q[job.lane].extend(job.key_words())
        d.start_i.value = start
        # Flush
        flush = 0
        for lane in range(2):
            if self.flush_req[lane]:
                flush |= 1 << lane
                self.flush_req[lane] = False
                self.seq_q[lane].clear()
                self.seq_cur[lane] = None
                self.key_q[lane].clear()
                if self.key_cur is not None and self.key_cur[0] == lane:
                    self.key_cur = None
                self.take_at[lane] = None
                self.ready_cycle[lane] = None
                self.done[lane] = True
                self.dead[lane] = True
        d.flush_i.value = flush
        self.flushed_prev = [bool((flush >> lane) & 1) for lane in range(2)]
        # Take of a ready block
        taken = 0
        for lane in range(2):
            if self.take_at[lane] is not None and cycle >= self.take_at[lane]:
                taken |= 1 << lane
                job = self.active[lane]
                final = self.ready_final[lane]
                job.blocks.append((self._block_bytes(job), final))
                self.take_at[lane] = None
                self.ready_cycle[lane] = None
                if final:
                    self.done[lane] = True
        d.taken_i.value = taken
        self.taken_now = taken
        # Message words
        valid = 0
        for lane in range(2):
            if self.seq_cur[lane] is None and self.seq_q[lane] and rng.random() >= self.seq_gap:
                self.seq_cur[lane] = self.seq_q[lane].popleft()
            if self.seq_cur[lane] is not None:
                data, nbytes, last = self.seq_cur[lane]
                valid |= 1 << lane
                self.seq_data[lane].value = data
                self.seq_nbytes[lane].value = nbytes
                self.seq_last[lane].value = int(last)
        d.seq_valid_i.value = valid
        # Key words, one lane's word at a time
        if self.key_cur is None and rng.random() >= self.key_gap:
            for k in range(2):
                lane = (self.key_rr + k) & 1
                if self.key_q[lane]:
                    self.key_cur = (lane, self.key_q[lane].popleft())
                    self.key_rr = lane ^ 1
                    break
        if self.key_cur is not None:
            lane, (data, nbytes, last) = self.key_cur
            d.key_valid_i.value = 1
            d.key_lane_i.value = lane
            d.key_data_i.value = data
            d.key_nbytes_i.value = nbytes
            d.key_last_i.value = int(last)
        else:
            d.key_valid_i.value = 0
        # Holds
        hold = 0
        for lane in range(2):
            self.hold[lane] = int(self.hold_force[lane] or
                                  (self.hold_rate > 0 and rng.random() < self.hold_rate))
            hold |= self.hold[lane] << lane
        d.hold_i.value = hold
        # Restore writes, one per cycle
        self.rs_word_now = False
        if self.rs_q:
            lane, kind, widx, nbytes, plain, data = self.rs_q.popleft()
            d.rs_valid_i.value = 1
            d.rs_lane_i.value = lane
            d.rs_kind_i.value = kind
            d.rs_widx_i.value = widx
            d.rs_nbytes_i.value = nbytes
            d.rs_plain_i.value = plain
            d.rs_data_i.value = data
            self.rs_word_now = kind == RS_WORD
        else:
            d.rs_valid_i.value = 0

    def sample(self, cycle):
        rd = self.rd
        err = self.loop.error
        seq_ready = rd["seq_ready_o"]()
        for lane in range(2):
            if (seq_ready >> lane) & 1:
                if self.seq_cur[lane] is None:
                    err(f"lane {lane}: message ready without a word")
                self.seq_cur[lane] = None
        if rd["key_ready_o"]():
            if self.key_cur is None:
                err("key ready without a key word")
            self.key_cur = None
        if rd["bb_wr_valid_o"]():
            self._write(cycle, rd["bb_wr_idx_o"](), rd["bb_wr_half_mask_o"](),
                        rd["bb_wr_data_o"]())
        ready = rd["blk_ready_o"]()
        final = rd["blk_final_o"]()
        for lane in range(2):
            bit = (ready >> lane) & 1
            # ready falls at the end of the take or flush cycle
            if self.flushed_prev[lane] or (self.taken_now >> lane) & 1:
                continue
            if self.ready_cycle[lane] is None:
                if bit and self.take_at[lane] is None:
                    if self.active[lane] is None or self.done[lane]:
                        err(f"lane {lane}: block ready without a job")
                        continue
                    self.ready_cycle[lane] = cycle
                    self.ready_final[lane] = (final >> lane) & 1
                    self.take_at[lane] = cycle + 1 + self.rng.randint(0, self.take_max)
            elif not bit:
                err(f"lane {lane}: block ready dropped before the take")
        # A non-final part is done when its inputs are used up and the lane is idle.
        idle = rd["idle_o"]()
        for lane in range(2):
            job = self.active[lane]
            if (job is not None and job.part and not self.done[lane] and
                    cycle > self.start_cycle[lane] and (idle >> lane) & 1 and
                    not self.seq_q[lane] and self.seq_cur[lane] is None and
                    not self.key_q[lane] and
                    (self.key_cur is None or self.key_cur[0] != lane) and
                    self.take_at[lane] is None):
                self.done[lane] = True
        self.hold_prev = list(self.hold)
        self.rs_word_prev = self.rs_word_now

    def _write(self, cycle, idx, mask, data):
        self.writes += 1
        if mask == 3:
            owner = 0
        elif mask in (1, 2):
            owner = mask >> 1
        else:
            self.loop.error(f"block-buffer write with half mask {mask}")
            return
        if self.dead[owner] and self.check_dead:
            self.loop.error(f"lane {owner}: write to word {idx} after its flush")
        if self.ready_cycle[owner] is not None and cycle > self.ready_cycle[owner]:
            self.loop.error(f"lane {owner}: write to word {idx} after its block was ready")
        if self.hold_prev[owner] and not self.rs_word_prev:
            self.loop.error(f"lane {owner}: write to word {idx} from a step made while held")
        if idx >= PAIR_BASE:
            if mask == 3:
                self.loop.error("pair write with both halves")
                return
            k = idx - PAIR_BASE
            sh = 32 * owner
            keep = ~(MASK32 << sh) & MASK64
            self.buf[2 * k] = (self.buf[2 * k] & keep) | ((data & MASK32) << sh)
            self.buf[2 * k + 1] = (self.buf[2 * k + 1] & keep) | ((data >> 32) << sh)
        elif idx < BB_WORDS:
            if mask != 3:
                self.loop.error(f"single-word write to {idx} with half mask {mask}")
            self.buf[idx] = data
        else:
            self.loop.error(f"block-buffer write to index {idx}")
