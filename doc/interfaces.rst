Unit interfaces
===============


All payload types are in rtl/pkg/hce_pkg.sv. Valid/ready everywhere; transfer on valid&&ready;
sender holds valid and payload stable until the transfer. Clock/reset ports: clk_i, rst_ni
(eclk or aclk per unit). Top-level parameters (checked at elaboration in hce_top and in each unit
that takes them): NUM_CORES (1..4), NUM_QUEUES (1..8), NUM_CONTEXTS (4..64), NUM_KEYS (2..16),
AXI_DATA_W (64 or 128), RD_OUTSTANDING (2..16, power of 2), RD_BUF_BYTES (512..4096),
WR_OUTSTANDING (2..8), PREFETCH_PER_QUEUE (4), TREE_STACK_ENTRIES (64), DISPATCH_WINDOW (4..16).
Datacenter-RoT: 4,8,64,16,128,16,4096,8,4,64,16. Secure-boot: 1,2,4,2,64,2,512,2,4,64,4.
Read streams: NUM_STREAMS = 2*NUM_CORES, stream id = {core, lane}.


File lists
----------

Each unit folder has rtl/<unit>/<unit>.f listing its own .sv files relative to that .f file's
folder (used with `-F`). Package: rtl/pkg/pkg.f. Common cells: rtl/common/common.f and
rtl/tech/tech.f.


Common cells (rtl/common, rtl/tech) - exact ports
-------------------------------------------------

- hce_tech_sync_cell (clk_i, rst_ni, d_i, q_o): two-flop synchronizer cell, reset value 0.
- hce_sync_2ff #(WIDTH=1, RESET_VALUE='0) (clk_i, rst_ni, d_i[WIDTH-1:0], q_o[WIDTH-1:0])
- hce_rst_sync #(N_IN=1) (clk_i, arst_ni[N_IN-1:0], rst_no): asynchronous assert when any
  input is low, synchronous release (2 flops) in clk_i's domain.
- hce_pulse_sync (src_clk_i, src_rst_ni, src_pulse_i, dst_clk_i, dst_rst_ni, dst_pulse_o)
- hce_req_ack_sync #(WIDTH) (src_clk_i, src_rst_ni, src_valid_i, src_ready_o, src_data_i,
  dst_clk_i, dst_rst_ni, dst_valid_o, dst_ready_i, dst_data_o): quasi-static transfer.
- hce_async_fifo #(WIDTH, DEPTH=8) (wr_clk_i, wr_rst_ni, wr_valid_i, wr_ready_o, wr_data_i,
  rd_clk_i, rd_rst_ni, rd_valid_o, rd_ready_i, rd_data_o): Gray pointers, DEPTH power of 2
  >= 4, one transfer per cycle on each side when not full/empty.
- hce_sync_fifo #(WIDTH, DEPTH) (clk_i, rst_ni, in_valid_i, in_ready_o, in_data_i,
  out_valid_o, out_ready_i, out_data_o, count_o[$clog2(DEPTH+1)-1:0]): flop FIFO, first-word
  fall-through, full throughput.
- hce_skid_buf #(WIDTH) (clk_i, rst_ni, in_valid_i, in_ready_o, in_data_i, out_valid_o,
  out_ready_i, out_data_o): registered ready and data, full throughput.
- hce_rr_arb #(N) (clk_i, rst_ni, req_i[N], accept_i, gnt_o[N] one-hot or zero,
  gnt_idx_o[$clog2(N)]): combinational grant from a rotating priority; the priority moves past
  the granted requester when accept_i is high (the grant was used this cycle).
- hce_wrr_arb #(N, WEIGHT_W=8) (clk_i, rst_ni, req_i[N], weight_i[N][WEIGHT_W], accept_i,
  gnt_o[N], gnt_idx_o): weighted round-robin: a requester keeps the grant for up to weight
  accepted grants (0 is read as 1), then priority rotates; a requester that drops its request
  loses its turn.
- hce_credit_cnt #(MAX, INIT=MAX) (clk_i, rst_ni, take_i, give_i, avail_o, count_o).
- hce_tech_clkgate (clk_i, en_i, test_en_i, clk_o)
- hce_tech_ram_1p #(WIDTH, DEPTH) (clk_i, req_i, we_i, addr_i, wdata_i, rdata_o): 1-cycle read.
- hce_tech_ram_2p #(WIDTH, DEPTH) (clk_i, wr_en_i, wr_addr_i, wr_data_i, rd_en_i, rd_addr_i,
  rd_data_o): one write port, one read port, one clock, 1-cycle read.
- hce_secded_enc #(DATA_W) (data_i, code_o) / hce_secded_dec #(DATA_W) (code_i, data_o,
  corr_o, uncorr_o): Hsiao SECDED; code width from hce_ecc_pkg::secded_code_w(DATA_W).
- hce_ecc_ram_1p #(DATA_W, DEPTH) (clk_i, rst_ni, req_i, we_i, addr_i, wdata_i, rvalid_o,
  rdata_o, inj_i (hce_ecc_inj_t), inj_fired_o, evt_o (hce_ecc_evt_t)): read data and
  evt_o valid 2 cycles after a read request (RAM cycle + registered decode).
- hce_ecc_ram_2p #(DATA_W, DEPTH) (clk_i, rst_ni, wr_en_i, wr_addr_i, wr_data_i, rd_en_i,
  rd_addr_i, rd_valid_o, rd_data_o, inj_i, inj_fired_o, evt_o): same, 2-cycle read latency.
  Injection: while inj_i.arm is high the next write has code bit inj_i.bit_a (and bit_b when
  inj_i.dbl) inverted; inj_fired_o pulses on that write.
- Checkers (dv/assert): hce_hs_chk #(WIDTH) (clk_i, rst_ni, valid_i, ready_i, data_i);
  hce_fifo_chk #(DEPTH) (clk_i, rst_ni, push_i, pop_i, full_i, empty_i);
  hce_credit_chk #(MAX) (clk_i, rst_ni, take_i, give_i, count_i);
  hce_onehot_chk #(N) (clk_i, rst_ni, en_i, vec_i) (vec one-hot when en_i, else zero-or-one-hot).


Unified core (eclk) hce_core
----------------------------

  cmd_valid_i, cmd_ready_o, cmd_i (hce_core_cmd_t): one command queued beyond the running one.
  bb_wr_valid_i, bb_wr_i (hce_bb_wr_t): block-buffer word writes from the padding unit; no
    ready; the padding unit writes a block only after the previous block was taken.
  bb_taken_o: pulse in the cycle a CORE_BLOCK captures the block buffer (buffer free after it).
  dig_valid_o, dig_ready_i, dig_words_o [BLK_WORDS-1:0][WORD_W-1:0]: digest copy to squeeze
    (CORE_DIGEST). SHA-2: words 0..7 are H0..H7 (SHA-224/256: lane 0 in bits 31:0, lane 1 in
    63:32). Keccak: words 0..20 are lanes 0..20 (rate part; the squeeze uses the first r/64).
  st_rd_en_i, st_rd_idx_i [STATE_IDX_W], st_rd_data_o (1 cycle later),
  st_wr_en_i, st_wr_idx_i, st_wr_half_mask_i [LANES], st_wr_data_i: save/restore port, used
    only while the core is idle (busy_o low). SHA-2: idx 0..7 = H0..H7; Keccak: idx 0..24.
  busy_o: a command is executing or queued.
  abort_i [LANES]: discard the running block's chaining update for that lane.
  par_err_o [LANES]: pulse, lane parity error seen on a state-bank read (which group in
    par_grp_o [LANES][1:0], one bit per 32-bit half); par_inj_i (hce_ecc_inj_t: bit_a = lane
    index 0..24, bit_b = bit 0..63 in that lane, dbl = also flip bit_b^32) flips stored bits on
    the next state-bank write of that lane.
  Throughput (measured from back-to-back CORE_BLOCK commands): SHA-512 <= 88 eclk per block;
  SHA-224/256 both lanes <= 72 per block pair; Keccak (any rate) <= 28 per block.


Squeeze (eclk) hce_squeeze
--------------------------

  cmd_valid_i, cmd_ready_o, cmd_i (hce_sqz_cmd_t); dig_valid_i, dig_ready_o, dig_words_i (from
  the core); out_valid_o, out_ready_i, out_o (hce_out_word_t, kind OUT_DATA, burst_end every
  OUT_BURST_WORDS words and on the last word of each command); done_o pulse when the last word
  of a command transfers. Byte order: SHA-2 digest bytes are the big-endian bytes of H0, H1,
  ...; Keccak output bytes are the little-endian bytes of lanes 0, 1, ...; the output word has
  output byte 0 in bits 7:0. skip bytes of the copy are dropped first, then nbytes output.


Core cluster (eclk) hce_cluster #(CORE_ID, AXI_DATA_W)
------------------------------------------------------

  job_valid_i, job_ready_o, job_i (hce_core_job_t; job_i.lane selects the lane)
  lane_busy_o [LANES]; lane_sha256_o [LANES] (lane runs a SHA-224/256 job)
  A lane-1 job is accepted only when lane 1 is idle and lane 0 is idle or runs SHA-224/256 (and
  the new job is SHA-224/256); vice versa for lane 0. 64-bit and Keccak jobs use lane 0 only and
  need both lanes idle.
  rd_cmd_valid_o, rd_cmd_ready_i, rd_cmd_o (hce_rd_cmd_t, stream = {CORE_ID, lane})
  rd_valid_i [LANES], rd_ready_o [LANES], rd_meta_i [LANES] (hce_rd_meta_t),
    rd_data_i [LANES][AXI_DATA_W]: one read stream per lane, bytes packed from byte 0.
  out_valid_o, out_ready_i, out_o (hce_out_word_t): per job, its DATA words then one STATUS.
  abort_i [LANES]: end the lane's job with ST_ABORTED (drain its read data; no further output).
  par_evt_o (hce_ecc_evt_t) and par_inj_i (hce_ecc_inj_t): state-bank lane parity.
  For HASH of cSHAKE128/256 the cluster reads aux (aux_len0 + aux_len1 bytes: N then S) before
  the source; a cSHAKE with both lengths 0 is SHAKE. out_len is resolved (never 0).
  Status: ST_OK; ST_DATA_BUS / ST_DATA_ECC on poison (meta.bus_err tells which; no DATA words
  after poison is seen: poison is always seen before any output because output follows the
  whole absorb); ST_STATE_PARITY on parity; ST_ABORTED; ST_UNSUPPORTED for ops/flags this build
  does not run yet (HMAC, KMAC, CHAIN, TREE, multi-part session flags other than first+last).


Dispatcher / top (eclk side)
----------------------------

  The dispatcher takes hce_job_t from the job async FIFO (a->e), holds up to DISPATCH_WINDOW
  jobs, resolves out_len (0 -> alg_digest_bytes), converts to hce_core_job_t and assigns to a
  free core (lane 0 now; pairing fields kept in its job table). Read commands of all clusters go
  through an RR arbiter into the read-command async FIFO (e->a). Read data: one async FIFO per
  stream (a->e). Output words: an arbiter grants whole bursts (up to burst_end or a STATUS word)
  among clusters into the output async FIFO (e->a).


Queue manager (aclk) hce_qm
---------------------------

  From CSR: qcfg_i [NUM_QUEUES] (hce_qcfg_t), sq_tail_wr_i [NUM_QUEUES] (doorbell pulse),
    cq_head_wr_i [NUM_QUEUES] (pulse), restart_i [NUM_QUEUES], abort_i [NUM_QUEUES] (pulses),
    eng_enable_i.
  To CSR: sq_head_o [NUM_QUEUES][RING_IDX_W], halted_o [NUM_QUEUES], inflight_o
    [NUM_QUEUES][7:0], idle_o.
  Descriptor reads (to the AXI port mux, ID class IDC_DESC, index = queue):
    desc_ar_valid_o, desc_ar_ready_i, desc_ar_o (hce_axi_ax_t);
    desc_r_valid_i, desc_r_ready_o, desc_r_i (hce_axi_r_t), desc_r_data_i [AXI_DATA_W].
  Job out: job_valid_o, job_ready_i, job_o (hce_job_t) -> job async FIFO.
  Job table write (to the completion writer, no ready): jt_wr_valid_o, jt_wr_job_id_o,
    jt_wr_entry_o (hce_jt_entry_t), in the cycle the job transfers on job_o.
  Direct completions: dcpl_valid_o, dcpl_ready_i, dcpl_o (hce_direct_cpl_t).
  From the completion writer: cw_job_free_valid_i, cw_job_free_id_i (job id reusable: its
    record is written and acknowledged); cw_cpl_done_valid_i, cw_cpl_done_queue_i (one CQ
    reservation released, for every record incl. direct ones); cw_err_valid_i, cw_err_queue_i
    (a non-OK completion was written: apply the queue's HALT/CONTINUE policy);
    cw_halt_valid_i, cw_halt_queue_i (record write failed: halt unconditionally);
    cq_tail_i [NUM_QUEUES][RING_IDX_W].
  Engine abort (crossed by the top to the dispatcher): eng_abort_valid_o, eng_abort_ready_i,
    eng_abort_mask_o [NUM_QUEUES].
  RAS: desc buffer evt_o (hce_ecc_evt_t), inj_i (hce_ecc_inj_t), inj_fired_o.


Read DMA (aclk) hce_rdma
------------------------

  cmd_valid_i, cmd_ready_o, cmd_i (hce_rd_cmd_t) from the read-command async FIFO;
  ar_valid_o, ar_ready_i, ar_o (hce_axi_ax_t, class IDC_DATA, index = reorder-buffer slot);
  r_valid_i, r_ready_o, r_i (hce_axi_r_t), r_data_i [AXI_DATA_W];
  out_valid_o [NUM_STREAMS], out_ready_i [NUM_STREAMS], out_meta_o [NUM_STREAMS]
    (hce_rd_meta_t), out_data_o [NUM_STREAMS][AXI_DATA_W] -> per-stream async FIFOs;
  RAS: evt_o, inj_i, inj_fired_o for the reorder buffer.


Write DMA + completion writer (aclk) hce_wdma, hce_cplw
-------------------------------------------------------

  Output words in: out_valid_i, out_ready_o, out_i (hce_out_word_t) from the output FIFO.
  Job table write from the QM (see above); direct completions from the QM.
  Writes to the AXI port mux: data class (index = write slot) and completion class (index =
    queue): aw_valid/ready/ax, w_valid/ready/data/strb/last, b_valid/ready/b per client.
  qcfg_i [NUM_QUEUES]; cq_tail_o [NUM_QUEUES]; the cw_* outputs listed for the QM;
  cq_irq_o [NUM_QUEUES] (pulse after the record's BRESP when the job's irq flag is set);
  err_rec_valid_o, err_rec_ready_i, err_rec_o (hce_err_rec_t) for every non-OK completion and
  for a failed record write.


AXI port mux (aclk) hce_axi_mux
-------------------------------

  Arbitrates AR among read clients and AW among write clients; the W beats of one burst are
  never interleaved with another's (W follows AW order); routes R and B by ID class. Drives the
  top-level AXI4 manager port (m_axi_*; ARBURST=INCR, ARSIZE=log2(AXI_DATA_W/8), ARCACHE=0011,
  ARPROT=000, ARLOCK=0, ARQOS=0, same for AW).


CSR block (aclk) hce_csr
------------------------

  AXI4-Lite subordinate (s_axil_*), 32-bit, register map in hce_pkg (REG_*, QREG_*).
  Addresses >= ENG_REG_BASE and REG_KEY_ZEROIZE..REG_CTX_VALID_HI are forwarded over the CSR
  crossing: csr_req_valid_o, csr_req_ready_i, csr_req_o (hce_csr_req_t); csr_rsp_valid_i,
  csr_rsp_ready_o, csr_rsp_i (hce_csr_rsp_t). Key data/commit: key_load_valid_o,
  key_load_ready_i, key_load_o (hce_key_load_t). Interrupts: irq_cq_o [NUM_QUEUES], irq_err_o.
  RAS: error-log FIFO fed by err_rec_*; correctable counters fed by hce_ras_evt_t events from
  aclk RAMs and from the RAS event FIFO (e->a); injection outputs per RAM id.
