"""Read side of the cluster: accepts rd_cmd_o with random stalls, checks each command (stream =
{CORE_ID, lane}, job id of a job running on that lane, the next bytes of the job's aux then
source buffer, len >= 1) and answers it on that lane's read stream from the test memory:
beats packed from byte 0, nbytes valid (the rest random), last on the final beat of each
command, random gaps per lane, optional poison on one beat of a job."""

from collections import deque


class StreamResponder:
    def __init__(self, env, rng, beat_bytes, cmd_ready_prob=0.8, gap_prob=0.3):
        self.env = env
        self.loop = env.loop
        self.dut = env.dut
        self.rng = rng
        self.beat_bytes = beat_bytes
        self.cmd_ready_prob = cmd_ready_prob
        self.gap_prob = [gap_prob, gap_prob]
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
        self._w(self.dut.rd_valid_i, 0)
        self._w(self.dut.rd_cmd_ready_i, 0)
        self._cmd_ready = 0

    def drive(self, cycle):
        self._cmd_ready = 1 if self.rng.random() < self.cmd_ready_prob else 0
        self._w(self.dut.rd_cmd_ready_i, self._cmd_ready)
        valid = 0
        for ln in (0, 1):
            if self.cur[ln] is None and self.queues[ln]:
                if self.rng.random() >= self.gap_prob[ln]:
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
        self._w(self.dut.rd_valid_i, valid)

    def sample(self, cycle):
        dut = self.dut
        ready = int(dut.rd_ready_o.value)
        for ln in (0, 1):
            if self.cur[ln] is not None and ready >> ln & 1:
                job = self.cur[ln][5]
                job.beats_sent += 1
                self.beats += 1
                self.last_activity = cycle
                self.cur[ln] = None
        if self._cmd_ready and int(dut.rd_cmd_valid_o.value):
            self._command(cycle)

    def _command(self, cycle):
        dut = self.dut
        err = self.loop.error
        stream = int(dut.rd_cmd_stream_o.value)
        job_id = int(dut.rd_cmd_job_id_o.value)
        addr = int(dut.rd_cmd_addr_o.value)
        length = int(dut.rd_cmd_len_o.value)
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
