"""Read side of the cluster: accepts rd_cmd_o with random stalls, checks each command (stream =
{CORE_ID, lane}, job id of a job running on that lane, the next bytes of the job's aux then
source buffer, len >= 1) and answers it on that lane's read stream from the test memory:
beats packed from byte 0, nbytes valid (the rest random), last on the final beat of each
command, random gaps and long stalls per lane, optional poison on one beat of a job."""

from collections import deque

from tb_cycle_loop import reader


class StreamResponder:
    def __init__(self, env, rng, beat_bytes, cmd_ready_prob=0.8, gap_prob=0.3,
                 stall_prob=0.0, stall_max=60):
        self.env = env
        self.loop = env.loop
        self.dut = env.dut
        self.rng = rng
        self.beat_bytes = beat_bytes
        self.cmd_ready_prob = cmd_ready_prob
        self.gap_prob = [gap_prob, gap_prob]
        # Long stalls (a slow memory): with stall_prob per cycle a lane's stream pauses for
        # 1..stall_max cycles.
        self.stall_prob = stall_prob
        self.stall_max = stall_max
        self.stall_until = [0, 0]
        self.queues = [deque(), deque()]
        self.cur = [None, None]
        self.cmds = 0
        self.beats = 0
        self.last_activity = 0
        self._cache = {}
        d = self.dut
        self.lane_sigs = [
            (d.rd0_nbytes_i, d.rd0_last_i, d.rd0_poison_i, d.rd0_bus_err_i, d.rd0_data_i),
            (d.rd1_nbytes_i, d.rd1_last_i, d.rd1_poison_i, d.rd1_bus_err_i, d.rd1_data_i),
        ]
        self._cmd_ready = 0
        self.s_rd_valid = d.rd_valid_i
        self.s_cmd_ready = d.rd_cmd_ready_i
        self.r_rd_ready = reader(d.rd_ready_o)
        self.r_cmd_valid = reader(d.rd_cmd_valid_o)
        self.r_cmd_stream = reader(d.rd_cmd_stream_o)
        self.r_cmd_job_id = reader(d.rd_cmd_job_id_o)
        self.r_cmd_addr = reader(d.rd_cmd_addr_o)
        self.r_cmd_len = reader(d.rd_cmd_len_o)
        self.r_cmd_spill = reader(d.rd_cmd_spill_o)
        self.r_cmd_spill_seq = reader(d.rd_cmd_spill_seq_o)

    def _w(self, sig, val):
        key = id(sig)
        if self._cache.get(key) != val:
            sig.value = val
            self._cache[key] = val

    def idle(self):
        return not self.queues[0] and not self.queues[1] and self.cur == [None, None]

    def reset(self):
        self.queues = [deque(), deque()]
        self.cur = [None, None]
        self._w(self.s_rd_valid, 0)
        self._w(self.s_cmd_ready, 0)
        self._cmd_ready = 0

    def _spill_held(self):
        """A spill read waits, as the read DMA holds it, until the write DMA has the BRESPs of
        spill_seq spill bursts of the core (hce_pkg spill_seq_ok): here, until the scoreboard
        has taken that many spill bursts."""
        if not self.r_cmd_valid() or not self.r_cmd_spill():
            return False
        done = self.env.sb.spill_bursts & 0xFF
        return ((done - self.r_cmd_spill_seq()) & 0x80) != 0

    def drive(self, cycle):
        p = self.cmd_ready_prob
        self._cmd_ready = 1 if p >= 1.0 or self.rng.random() < p else 0
        if self._spill_held():
            self._cmd_ready = 0
        self._w(self.s_cmd_ready, self._cmd_ready)
        valid = 0
        for ln in (0, 1):
            if self.cur[ln] is None and self.queues[ln] and cycle >= self.stall_until[ln]:
                if self.stall_prob and self.rng.random() < self.stall_prob:
                    self.stall_until[ln] = cycle + self.rng.randint(1, self.stall_max)
                    continue
                gap = self.gap_prob[ln]
                if gap <= 0.0 or self.rng.random() >= gap:
                    self.cur[ln] = self.queues[ln].popleft()
                    nbytes, last, poison, bus_err, data, _job = self.cur[ln]
                    sig = self.lane_sigs[ln]
                    self._w(sig[0], nbytes)
                    self._w(sig[1], last)
                    self._w(sig[2], poison)
                    self._w(sig[3], bus_err)
                    self._w(sig[4], data)
            if self.cur[ln] is not None:
                valid |= 1 << ln
        self._w(self.s_rd_valid, valid)

    def sample(self, cycle):
        cur = self.cur
        if cur[0] is None and cur[1] is None:
            ready = 0
        else:
            ready = self.r_rd_ready()
        for ln in (0, 1):
            if cur[ln] is not None and ready >> ln & 1:
                job = self.cur[ln][5]
                job.beats_sent += 1
                self.beats += 1
                self.last_activity = cycle
                self.cur[ln] = None
        if self._cmd_ready and self.r_cmd_valid():
            self._command(cycle)

    def _command(self, cycle):
        err = self.loop.error
        stream = self.r_cmd_stream()
        job_id = self.r_cmd_job_id()
        addr = self.r_cmd_addr()
        length = self.r_cmd_len()
        self.cmds += 1
        self.last_activity = cycle
        lane = stream & 1
        core = stream >> 1
        if core != self.env.core_id:
            err(f"read command stream {stream:#x}: core {core}, expected {self.env.core_id}")
        job = self.env.running.get(job_id)
        if job is None:
            err(f"read command for job id {job_id}, which is not running "
                f"(addr {addr:#x} len {length})")
            return
        if job.lane != lane:
            err(f"{job.label}: read command on stream lane {lane}, job runs on lane {job.lane}")
        if length < 1:
            err(f"{job.label}: read command with len {length}")
            return
        if self.r_cmd_spill():
            # A fill of a spilled entry from the scratch buffer (TREE), not a job segment.
            if not job.pass_job or length > 64 or addr & 63:
                err(f"{job.label}: spill read addr {addr:#x} len {length}")
            job.spill_reads += 1
            self._queue_beats(job, lane, addr, length)
            return
        if job.reads_complete():
            err(f"{job.label}: read command addr {addr:#x} len {length} beyond the job's "
                f"buffers")
            return
        seg_addr, seg_len = job.segments[job.read_pos]
        exp_addr = seg_addr + job.read_off
        if addr != exp_addr or job.read_off + length > seg_len:
            err(f"{job.label}: read command addr {addr:#x} len {length}, expected the next "
                f"bytes at {exp_addr:#x} (at most {seg_len - job.read_off} bytes of segment "
                f"{job.read_pos})")
            return
        job.read_off += length
        if job.read_off == seg_len:
            job.read_pos += 1
            job.read_off = 0
        self._queue_beats(job, lane, addr, length)

    def _queue_beats(self, job, lane, addr, length):
        data = self.env.mem_read(addr, length)
        bb = self.beat_bytes
        for off in range(0, length, bb):
            chunk = data[off:off + bb]
            word = int.from_bytes(chunk, "little")
            if len(chunk) < bb:  # bytes past nbytes are random
                word |= self.rng.getrandbits(8 * (bb - len(chunk))) << (8 * len(chunk))
            poison = 0
            bus_err = 0
            if job.poison is not None and job.beats_total == job.poison[0]:
                poison = 1
                bus_err = job.poison[1]
            last = int(off + bb >= length)
            self.queues[lane].append((len(chunk), last, poison, bus_err, word, job))
            job.beats_total += 1
