// hce_wdma: write DMA: output words to AXI write bursts, per-job BRESP accounting.
// Function : the job table (indexed by job id, written by the queue manager when a job starts)
//            holds each job's destination pointer, output byte count and completion fields.
//            DATA words are gathered into beats with strobes at the destination alignment and
//            closed into bursts of up to 16 beats inside one 16-beat-aligned block (so never
//            across 4 KiB); a closed burst takes a free write slot (AWID index), at most
//            WR_OUTSTANDING wait for BRESP. A spill burst (header, 8 words) is written at the
//            header's address with AWID {IDC_SPILL, core}, SPILL_PER_CORE per core in flight,
//            outside the job's pointer and byte count; one that waits for its core's room is
//            moved with its beats into its core's spill park, so later AWs pass it;
//            spill_done_cnt_o counts its BRESPs per core. Each job counts its closed bursts
//            (data and spill) that wait for BRESP; after its STATUS word and a zero count the
//            job completion (WRITE_BUS if a BRESP failed) goes to the completion writer. ST_RETRY rewinds the job's pointer (not spills);
//            once every burst of the first attempt has its BRESP the job's bit of
//            rew_done_tgl_o toggles (the output arbiter holds the retry's DATA words until
//            then, so they never wait at the output FIFO's head).
// Latency  : a word that completes a beat is in the W FIFO 1 cycle after it is taken; burst
//            closed to AW valid 1 cycle, its first W beat offered with the AW; last BRESP to
//            job completion valid 1 cycle (STATUS after the last BRESP: 2 cycles).
// Handshake: valid/ready on words, AW, W, B and the job completion; W beats are offered only
//            for bursts whose AW has been issued, in AW order, WLAST on beat len. b_ready_o
//            and spill_b_ready_o are always high (one B per cycle). jt_wr_valid_i: no ready.
module hce_wdma
  import hce_pkg::*;
  import hce_dma_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned WR_OUTSTANDING = 8,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter int unsigned NUM_CORES = 4,
    localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Output words from the output FIFO
    input logic out_valid_i,  // word offered
    output logic out_ready_o,  // word taken
    input hce_out_word_t out_i,  // DATA or STATUS word
    // Job table write from the queue manager
    input logic jt_wr_valid_i,  // a job starts
    input logic [JOB_ID_W-1:0] jt_wr_job_id_i,  // its job id
    input hce_jt_entry_t jt_wr_entry_i,  // its completion fields and destination
    // AXI write, data class (index = write slot) and spill class (index = core)
    output logic aw_valid_o,  // burst request
    input logic aw_ready_i,  // burst accepted
    output hce_axi_ax_t aw_o,  // burst
    output logic w_valid_o,  // beat offered
    input logic w_ready_i,  // beat accepted
    output logic [AXI_DATA_W-1:0] w_data_o,  // beat data
    output logic [BEAT_BYTES-1:0] w_strb_o,  // beat strobes
    output logic w_last_o,  // last beat of the burst
    input logic b_valid_i,  // write response
    output logic b_ready_o,  // always ready
    input hce_axi_b_t b_i,  // id, resp
    input logic spill_b_valid_i,  // spill write response (class IDC_SPILL)
    output logic spill_b_ready_o,  // always ready
    input hce_axi_b_t spill_b_i,  // id (index = core), resp
    // Spill BRESPs taken per core, to the read DMA's spill-read ordering
    output logic [NUM_CORES-1:0][7:0] spill_done_cnt_o,  // wraps at 256
    // Spill BRESPs per core as a Gray count from a flop, to the output arbiter (crossing)
    output logic [NUM_CORES-1:0][SPILL_RET_W-1:0] spill_ret_gray_o,  // spill credits returned
    // Rewind done: toggles once per ST_RETRY of a job when its first attempt's BRESPs are in
    output logic [MAX_WINDOW-1:0] rew_done_tgl_o,  // index = job id, to the engine (crossing)
    // Job completions to the completion writer
    output logic job_cpl_valid_o,  // a job is complete
    input logic job_cpl_ready_i,  // completion taken
    output hce_job_cpl_t job_cpl_o  // completion
);

  localparam int unsigned BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int unsigned NUM_JOBS = DISPATCH_WINDOW;
  localparam int unsigned JOB_IDX_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;
  localparam int unsigned WSLOT_W = (WR_OUTSTANDING > 1) ? $clog2(WR_OUTSTANDING) : 1;
  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned W_DEPTH = BURST_BEATS;
  localparam int unsigned SPILL_MAX = NUM_CORES * SPILL_PER_CORE;
  localparam int unsigned JCNT_W = $clog2(AW_DEPTH + 2 + WR_OUTSTANDING + SPILL_MAX + 1);

  if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : gen_err_data_w
    $error("hce_wdma: AXI_DATA_W must be 64 or 128");
  end
  if (WR_OUTSTANDING < 2 || WR_OUTSTANDING > MAX_WR_OUTSTANDING) begin : gen_err_outstanding
    $error("hce_wdma: WR_OUTSTANDING must be 2..8");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_wdma: DISPATCH_WINDOW must be 4..16");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_wdma: NUM_CORES must be 1..4");
  end
  if (SPILL_CREDITS != SPILL_PER_CORE + 1) begin : gen_err_credits
    $error("hce_wdma: the output arbiter's spill credits must be SPILL_PER_CORE + 1 (the park)");
  end

  typedef struct packed {
    logic [QID_W-1:0] queue;
    logic [15:0]      sq_idx;
    logic [TAG_W-1:0] tag;
    logic             irq;
  } job_info_t;

  // ---------------------------------------------------------------------------------------------
  // Input: the output FIFO's head word (its storage is the register) feeds the gather directly.
  // ---------------------------------------------------------------------------------------------
  logic          iw_valid;
  logic          iw_ready;
  hce_out_word_t iw;

  // A DATA word of a job being rewound (ST_RETRY) waits at the FIFO head until every burst of
  // the job's first attempt has its BRESP, so no older write lands after a newer one. The
  // output arbiter sends no DATA word of a rewound job before rew_done_tgl_o has toggled, so
  // this hold is a safeguard that does not act (no word of another job waits behind it).
  logic          retry_hold;

  assign iw_valid    = out_valid_i && !retry_hold;
  assign iw          = out_i;
  assign out_ready_o = iw_ready;

  // ---------------------------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------------------------
  logic [ADDR_W-1:0] jdst_q[NUM_JOBS];  // start of the destination, for a rewind
  logic [ADDR_W-1:0] jaddr_q[NUM_JOBS];  // next destination byte
  logic [LEN_W-1:0] jbytes_q[NUM_JOBS];  // output bytes so far
  job_info_t jinfo_q[NUM_JOBS];
  hce_status_e jst_q[NUM_JOBS];
  logic [15:0] jdet_q[NUM_JOBS];
  logic [JCNT_W-1:0] jcnt_q[NUM_JOBS];  // closed bursts waiting for BRESP
  logic [NUM_JOBS-1:0] jwerr_q;  // a data BRESP of the job failed
  logic [NUM_JOBS-1:0] jpend_q;  // STATUS received, completion not yet sent
  logic [NUM_JOBS-1:0] jrew_q;  // rewound by ST_RETRY: first-attempt BRESPs still due
  logic [NUM_JOBS-1:0] jhold;  // rewound and a burst still counted: DATA words wait

  logic [JOB_IDX_W-1:0] iw_job;
  logic [JOB_IDX_W-1:0] jt_job;
  logic word_adv;
  logic status_valid;
  logic status_retry;  // the STATUS word is ST_RETRY: rewind, no completion
  logic status_final;  // any other STATUS word: the job ends
  logic close_valid;
  logic [JOB_ID_W-1:0] close_job;

  logic b_fire;  // a data or spill BRESP is taken
  logic data_b_fire;
  logic spill_b_fire;
  logic [WSLOT_W-1:0] b_slot;
  logic [JOB_ID_W-1:0] b_job;
  logic b_err;

  // Spill pointer: the address and core of the spill burst being received
  logic [ADDR_W-1:0] spill_addr_q;
  logic [CORE_ID_W-1:0] spill_core_q;
  logic hdr_take;
  logic [ADDR_W-1:0] word_addr;

  logic [NUM_JOBS-1:0] cpl_req;
  logic [NUM_JOBS-1:0] cpl_gnt;
  logic [JOB_IDX_W-1:0] cpl_idx;
  logic cpl_skid_ready;
  logic cpl_go;
  hce_job_cpl_t cpl_d;

  assign iw_job       = JOB_IDX_W'(iw.job_id);
  assign jt_job       = JOB_IDX_W'(jt_wr_job_id_i);
  assign status_retry = status_valid && (iw.status == ST_RETRY);
  assign status_final = status_valid && (iw.status != ST_RETRY);
  assign retry_hold   = (out_i.kind == OUT_DATA) && jhold[JOB_IDX_W'(out_i.job_id)];

  always_ff @(posedge clk_i) begin
    if (jt_wr_valid_i) begin
      jinfo_q[jt_job].queue  <= jt_wr_entry_i.queue;
      jinfo_q[jt_job].sq_idx <= jt_wr_entry_i.sq_idx;
      jinfo_q[jt_job].tag    <= jt_wr_entry_i.tag;
      jinfo_q[jt_job].irq    <= jt_wr_entry_i.irq;
    end
  end

  // Destination pointer and byte count: set at job start and at a rewind, advanced per DATA
  // word. The start of one job and a word of another may fall in the same cycle; a job's table
  // entry is written only while its id is free, so the two never address the same entry.
  for (genvar j = 0; j < NUM_JOBS; j++) begin : gen_jptr
    logic init;
    logic adv;
    logic rewind;
    assign init   = jt_wr_valid_i && (jt_job == JOB_IDX_W'(j));
    assign adv    = word_adv && !iw.spill && (iw_job == JOB_IDX_W'(j));
    assign rewind = status_retry && (iw_job == JOB_IDX_W'(j));

    always_ff @(posedge clk_i) begin
      if (init) begin
        jdst_q[j] <= jt_wr_entry_i.dst_addr;
      end
    end

    always_ff @(posedge clk_i) begin
      if (init) begin
        jaddr_q[j]  <= jt_wr_entry_i.dst_addr;
        jbytes_q[j] <= '0;
      end else if (rewind) begin
        jaddr_q[j]  <= jdst_q[j];
        jbytes_q[j] <= '0;
      end else if (adv) begin
        jaddr_q[j]  <= jaddr_q[j] + ADDR_W'(iw.nbytes);
        jbytes_q[j] <= jbytes_q[j] + LEN_W'(iw.nbytes);
      end
    end

    // The rewind flag holds the retry's DATA words while a burst of the first attempt is counted
    // (the ST_RETRY word closes the open burst, counted from the next cycle on).
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        jrew_q[j] <= 1'b0;
      end else if (init) begin
        jrew_q[j] <= 1'b0;
      end else if (rewind) begin
        jrew_q[j] <= 1'b1;
      end else if (jcnt_q[j] == '0) begin
        jrew_q[j] <= 1'b0;
      end
    end

    assign jhold[j] = jrew_q[j] && (jcnt_q[j] != '0);

    // One toggle per rewind, in the cycle the rewind flag falls (a flop, so the engine side
    // synchronizes it bit by bit).
    logic rew_done_tgl_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rew_done_tgl_q <= 1'b0;
      end else if (jrew_q[j] && (init || (!rewind && (jcnt_q[j] == '0)))) begin
        rew_done_tgl_q <= !rew_done_tgl_q;
      end
    end
    assign rew_done_tgl_o[j] = rew_done_tgl_q;
  end

  if (NUM_JOBS < MAX_WINDOW) begin : gen_rew_tie
    assign rew_done_tgl_o[MAX_WINDOW-1:NUM_JOBS] = '0;
  end

  // A spill header sets the spill pointer; its words advance it. Spill bytes never move the
  // job's pointer or byte count, and a rewind leaves the pointer alone (a retried job sends a
  // new header before each spill burst).
  always_ff @(posedge clk_i) begin
    if (hdr_take) begin
      spill_addr_q <= iw.data[ADDR_W-1:0];
      spill_core_q <= iw.data[ADDR_W+:CORE_ID_W];
    end else if (word_adv && iw.spill) begin
      spill_addr_q <= spill_addr_q + ADDR_W'(iw.nbytes);
    end
  end

  assign word_addr = iw.spill ? spill_addr_q : jaddr_q[iw_job];

  always_ff @(posedge clk_i) begin
    if (status_final) begin
      jst_q[iw_job]  <= iw.status;
      jdet_q[iw_job] <= iw.detail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jpend_q <= '0;
    end else begin
      if (status_final) begin
        jpend_q[iw_job] <= 1'b1;
      end
      if (cpl_go) begin
        jpend_q[cpl_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jwerr_q <= '0;
    end else begin
      if (b_fire && b_err) begin
        jwerr_q[JOB_IDX_W'(b_job)] <= 1'b1;
      end
      if (jt_wr_valid_i) begin
        jwerr_q[jt_job] <= 1'b0;
      end
    end
  end

  for (genvar j = 0; j < NUM_JOBS; j++) begin : gen_jcnt
    logic inc;
    logic dec;
    assign inc = close_valid && (JOB_IDX_W'(close_job) == JOB_IDX_W'(j));
    assign dec = b_fire && (JOB_IDX_W'(b_job) == JOB_IDX_W'(j));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        jcnt_q[j] <= '0;
      end else if (inc != dec) begin
        jcnt_q[j] <= inc ? jcnt_q[j] + 1'b1 : jcnt_q[j] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Gather
  // ---------------------------------------------------------------------------------------------
  logic                             wb_valid;
  logic                             wb_ready;
  logic            [AXI_DATA_W-1:0] wb_data;
  logic            [BEAT_BYTES-1:0] wb_strb;
  logic                             bq_valid;
  logic                             bq_ready;
  hce_wdma_burst_t                  bq;

  hce_wdma_gather #(
      .AXI_DATA_W(AXI_DATA_W),
      .W_DEPTH   (W_DEPTH),
      .AW_DEPTH  (AW_DEPTH)
  ) u_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .word_valid_i  (iw_valid),
      .word_ready_o  (iw_ready),
      .word_i        (iw),
      .job_addr_i    (word_addr),
      .spill_core_i  (spill_core_q),
      .word_adv_o    (word_adv),
      .status_valid_o(status_valid),
      .hdr_valid_o   (hdr_take),
      .close_valid_o (close_valid),
      .close_job_o   (close_job),
      .wb_valid_o    (wb_valid),
      .wb_ready_i    (wb_ready),
      .wb_data_o     (wb_data),
      .wb_strb_o     (wb_strb),
      .bq_valid_o    (bq_valid),
      .bq_ready_i    (bq_ready),
      .bq_o          (bq)
  );

  // ---------------------------------------------------------------------------------------------
  // Write slots and AW. The closed-burst FIFO's head is the AW request itself; its slot is the
  // lowest free one, frozen while the request waits for aw_ready_i so the AW payload stays
  // stable (only an issue takes a slot, so the frozen slot stays free). A spill burst takes no
  // slot but room in its core's spill FIFO (only its issue fills that FIFO, so the room stays).
  // ---------------------------------------------------------------------------------------------
  logic [NUM_CORES-1:0] spill_room;  // the core's spill FIFO has room
  logic [NUM_CORES-1:0] spill_pend;  // the core has a spill burst waiting for BRESP
  logic [JOB_ID_W-1:0] spill_job_head[NUM_CORES];  // job of the core's oldest spill burst
  logic [NUM_CORES-1:0] bq_core_oh;  // core of the spill burst at the closed-burst head
  logic [NUM_CORES-1:0] aw_core_oh;  // core of the spill burst at the AW request
  logic [NUM_CORES-1:0] sb_core_oh;  // core of the spill BRESP
  logic [JOB_ID_W-1:0] sb_job;
  logic [7:0] spill_done_q[NUM_CORES];
  logic bq_room;  // the closed-burst head has its write slot or spill room
  logic bq_offer;  // the closed-burst head is the AW request
  hce_wdma_burst_t aw_sel;  // the AW request: a parked spill burst or the closed-burst head
  // Spill parks: per core one spill burst that waits for its core's room, with its beats.
  localparam int unsigned SPILL_BEATS = SPILL_BURST_WORDS * 8 / BEAT_BYTES;
  localparam int unsigned PARK_CNT_W = $clog2(SPILL_BEATS + 1);
  localparam int unsigned PARK_BEAT_W = $clog2(SPILL_BEATS);
  localparam int unsigned PARK_IDX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  logic [NUM_CORES-1:0] park_valid_q;  // the core's park holds a spill burst
  logic [PARK_CNT_W-1:0] park_cnt_q;  // beats moved into the filling park so far
  logic [PARK_IDX_W-1:0] park_fill_q;  // core of the park that fills (while park_filling)
  logic park_filling_q;  // a park takes the beats at the W FIFO head
  hce_wdma_burst_t park_q[NUM_CORES];
  logic [AXI_DATA_W-1:0] park_data_q[NUM_CORES][SPILL_BEATS];
  logic [NUM_CORES-1:0] park_ready;  // parked, every beat in, and the core has room
  logic [PARK_IDX_W-1:0] park_sel;  // lowest core of park_ready
  logic park_start;  // the closed-burst head moves into its core's park
  logic park_load;  // a beat moves from the W FIFO into the filling park
  logic aw_from_park;  // the AW request is the parked burst of core park_sel
  logic wlen_valid;  // an issued burst still owes W beats (length FIFO not empty)
  logic [WR_OUTSTANDING-1:0] wslot_free_q;
  logic [JOB_ID_W-1:0] wslot_job_q[WR_OUTSTANDING];
  logic [WSLOT_W-1:0] low_slot;
  logic [WSLOT_W-1:0] alloc_slot;
  logic slot_hold_q;
  logic [WSLOT_W-1:0] slot_hold_idx_q;
  logic aw_issue;
  logic wlen_ready;

  always_comb begin
    low_slot = '0;
    for (int s = WR_OUTSTANDING - 1; s >= 0; s--) begin
      if (wslot_free_q[s]) begin
        low_slot = WSLOT_W'(s);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      bq_core_oh[c] = (32'(bq.core) == c);
      aw_core_oh[c] = (32'(aw_sel.core) == c);
      sb_core_oh[c] = (32'(spill_b_i.id[CORE_ID_W-1:0]) == c);
    end
  end

  // Spill parks. A spill burst at the closed-burst head whose core has no room would hold every
  // later AW; instead, once every issued burst has sent its beats (so the W FIFO's head is the
  // spill burst's first beat) and no park is filling, it leaves the closed-burst FIFO and its
  // SPILL_BEATS beats move into its core's park, one per cycle, while no AW issues from the
  // FIFO. A parked burst is the AW request as soon as its core has room, before the
  // closed-burst head (it is older; a spill burst of the same core behind it needs the same
  // room), lowest core first, unless the head's AW request is waiting for aw_ready_i (an offer
  // is not withdrawn); its beats then leave from its park in AW order. A spill burst of a core
  // whose park is occupied is not offered before the parked one (one AXI ID per core keeps AW
  // order); without room it waits at the head, which needs SPILL_PER_CORE bursts of its core in
  // flight and one parked. A park is refilled only once the W FIFO head is the new burst's
  // first beat, so every beat of the park's previous burst has left by then.
  always_comb begin
    park_ready = park_valid_q & spill_room;
    if (park_filling_q) begin
      park_ready[park_fill_q] = 1'b0;
    end
    park_sel = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (park_ready[c]) begin
        park_sel = PARK_IDX_W'(c);
      end
    end
  end

  assign bq_room = bq.spill ? (|(spill_room & bq_core_oh & ~park_valid_q)) : (|wslot_free_q);
  assign park_start = bq_valid && bq.spill && !(|(spill_room & bq_core_oh)) &&
      !(|(park_valid_q & bq_core_oh)) && !park_filling_q && !wlen_valid;
  assign park_load = park_filling_q && wb_valid;
  assign aw_from_park = (|park_ready) && !slot_hold_q;
  assign bq_offer = bq_valid && bq_room && !park_filling_q && !aw_from_park && wlen_ready;
  assign aw_sel = aw_from_park ? park_q[park_sel] : bq;

  assign alloc_slot = slot_hold_q ? slot_hold_idx_q : low_slot;
  assign aw_valid_o = bq_offer || (aw_from_park && wlen_ready);
  assign aw_issue = aw_valid_o && aw_ready_i;
  assign bq_ready = (aw_issue && !aw_from_park) || park_start;

  always_comb begin
    aw_o.id   = aw_sel.spill ? {IDC_SPILL, SLOT_IDX_W'(aw_sel.core)} :
        {IDC_DATA, SLOT_IDX_W'(alloc_slot)};
    aw_o.addr = aw_sel.addr;
    aw_o.len = AXI_LEN_W'(aw_sel.len);
    aw_o.size = 3'(BEAT_LOG2);
  end

  // slot_hold_q: the closed-burst head's AW request waits for aw_ready_i (its slot is frozen).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_hold_q     <= 1'b0;
      slot_hold_idx_q <= '0;
    end else begin
      slot_hold_q     <= bq_offer && !aw_ready_i;
      slot_hold_idx_q <= alloc_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q   <= '0;
      park_cnt_q     <= '0;
      park_fill_q    <= '0;
      park_filling_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (park_start && bq_core_oh[c]) begin
          park_valid_q[c] <= 1'b1;
        end else if (aw_issue && aw_from_park && (park_sel == PARK_IDX_W'(c))) begin
          park_valid_q[c] <= 1'b0;
        end
      end
      if (park_start) begin
        park_cnt_q     <= '0;
        park_fill_q    <= PARK_IDX_W'(bq.core);
        park_filling_q <= 1'b1;
      end else if (park_load) begin
        park_cnt_q     <= park_cnt_q + 1'b1;
        park_filling_q <= (park_cnt_q != PARK_CNT_W'(SPILL_BEATS - 1));
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_park
    always_ff @(posedge clk_i) begin
      if (park_start && bq_core_oh[c]) begin
        park_q[c] <= bq;
      end
    end

    for (genvar k = 0; k < SPILL_BEATS; k++) begin : gen_park_beat
      always_ff @(posedge clk_i) begin
        if (park_load && (park_fill_q == PARK_IDX_W'(c)) && (park_cnt_q == PARK_CNT_W'(k))) begin
          park_data_q[c][k] <= wb_data;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wslot_free_q <= '1;
    end else begin
      if (aw_issue && !aw_sel.spill) begin
        wslot_free_q[alloc_slot] <= 1'b0;
      end
      if (data_b_fire) begin
        wslot_free_q[b_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_issue && !aw_sel.spill) begin
      wslot_job_q[alloc_slot] <= aw_sel.job;
    end
  end

  // Spill bursts in flight per core, oldest first (their BRESPs return in AW order: one ID per
  // core), and the count of their BRESPs taken (OKAY or not: an error ends the job WRITE_BUS,
  // and a spill read waiting for the count must still be released).
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_spill
    logic push;
    logic pop;
    assign push = aw_issue && aw_sel.spill && aw_core_oh[c];
    assign pop  = spill_b_fire && sb_core_oh[c];

    hce_sync_fifo #(
        .WIDTH(JOB_ID_W),
        .DEPTH(SPILL_PER_CORE)
    ) u_spill_job_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push),
        .in_ready_o (spill_room[c]),
        .in_data_i  (aw_sel.job),
        .out_valid_o(spill_pend[c]),
        .out_ready_i(pop),
        .out_data_o (spill_job_head[c]),
        .count_o    ()
    );

    // The credit count crosses to eclk bit by bit: a Gray code from its own flop changes one
    // bit per BRESP, so the synchronized value is always a count the write DMA has had.
    logic [SPILL_RET_W-1:0] ret_next;
    logic [SPILL_RET_W-1:0] ret_gray_q;

    assign ret_next = spill_done_q[c][SPILL_RET_W-1:0] + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spill_done_q[c] <= '0;
        ret_gray_q      <= '0;
      end else if (pop) begin
        spill_done_q[c] <= spill_done_q[c] + 1'b1;
        ret_gray_q      <= ret_next ^ (ret_next >> 1);
      end
    end

    assign spill_done_cnt_o[c] = spill_done_q[c];
    assign spill_ret_gray_o[c] = ret_gray_q;
  end

  always_comb begin
    sb_job = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      sb_job |= sb_core_oh[c] ? spill_job_head[c] : '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W: beats in burst order; WLAST from the burst length. The head beat belongs to the oldest
  // issued burst whose beats are not all sent (the length FIFO's head) or, with none, to the
  // closed burst at the AW request, whose first beat may then leave with its AW (the mux takes
  // W only from a client whose AW it has granted). A one-beat burst that completes in its AW
  // cycle never enters the length FIFO. A parked spill burst always enters it, marked with its
  // core, and its beats come from that core's park.
  // ---------------------------------------------------------------------------------------------
  logic                   wlen_park;  // the head burst's beats are in a park
  logic [ PARK_IDX_W-1:0] wlen_core;  // ... of this core
  logic [BURST_LEN_W-1:0] wlen_head;
  logic [BURST_LEN_W-1:0] wlen_cur;
  logic [BURST_LEN_W-1:0] wbeat_q;
  logic                   w_fire;
  logic                   wlen_push;

  assign wlen_push = aw_issue && (aw_from_park || !(!wlen_valid && w_fire && w_last_o));

  // Spill bursts issue one per core ID and data bursts one per write slot, so at most
  // WR_OUTSTANDING + SPILL_MAX bursts owe beats; the FIFO's ready holds AWs beyond its depth.
  hce_sync_fifo #(
      .WIDTH(1 + PARK_IDX_W + BURST_LEN_W),
      .DEPTH(WR_OUTSTANDING)
  ) u_wlen_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wlen_push),
      .in_ready_o (wlen_ready),
      .in_data_i  ({aw_from_park, park_sel, aw_sel.len}),
      .out_valid_o(wlen_valid),
      .out_ready_i(w_fire && w_last_o && wlen_valid),
      .out_data_o ({wlen_park, wlen_core, wlen_head}),
      .count_o    ()
  );

  // The W FIFO's head belongs to a parked burst only while its park fills (then nothing is
  // offered on W: every issued burst has sent its beats).
  assign wlen_cur = wlen_valid ? wlen_head : bq.len;
  assign w_valid_o = wlen_valid ? (wlen_park || wb_valid) : (bq_offer && wb_valid);
  assign w_data_o = (wlen_valid && wlen_park) ?
      park_data_q[wlen_core][wbeat_q[PARK_BEAT_W-1:0]] : wb_data;
  assign w_strb_o = (wlen_valid && wlen_park) ? '1 : wb_strb;
  assign w_last_o = (wbeat_q == wlen_cur);
  assign w_fire = w_valid_o && w_ready_i;
  assign wb_ready = (w_fire && !(wlen_valid && wlen_park)) || park_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q <= '0;
    end else if (w_fire) begin
      wbeat_q <= w_last_o ? '0 : wbeat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // B
  // ---------------------------------------------------------------------------------------------
  // The port mux routes one B at a time from one hold register, so a data and a spill BRESP
  // never arrive in one cycle (a bound checker asserts it) and the job counters take one BRESP
  // per cycle. Both ports are always ready, so no ready depends on a valid. A spill BRESP of a
  // core without a spill burst in flight is taken and ignored.
  assign b_ready_o       = 1'b1;
  assign spill_b_ready_o = 1'b1;
  assign data_b_fire     = b_valid_i;
  assign spill_b_fire    = spill_b_valid_i && !b_valid_i && (|(spill_pend & sb_core_oh));
  assign b_fire          = data_b_fire || spill_b_fire;
  assign b_slot          = b_i.id[WSLOT_W-1:0];
  assign b_job           = data_b_fire ? wslot_job_q[b_slot] : sb_job;
  assign b_err           = data_b_fire ? b_i.resp[1] : spill_b_i.resp[1];

  // ---------------------------------------------------------------------------------------------
  // Job completion: STATUS received and no burst of the job waiting for BRESP.
  // ---------------------------------------------------------------------------------------------
  // The BRESP that ends a job's count completes it in the same cycle; no burst of a job closes
  // after its STATUS word, so a pending job's count only falls.
  logic [NUM_JOBS-1:0] b_dec;
  logic [NUM_JOBS-1:0] b_werr;

  always_comb begin
    for (int unsigned j = 0; j < NUM_JOBS; j++) begin
      b_dec[j]   = b_fire && (JOB_IDX_W'(b_job) == JOB_IDX_W'(j));
      b_werr[j]  = b_dec[j] && b_err;
      cpl_req[j] = jpend_q[j] && ((jcnt_q[j] == '0) || ((jcnt_q[j] == JCNT_W'(1)) && b_dec[j]));
    end
  end

  assign cpl_go = cpl_skid_ready && (|cpl_req);

  hce_rr_arb #(
      .N(NUM_JOBS)
  ) u_cpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cpl_req),
      .accept_i (cpl_go),
      .gnt_o    (cpl_gnt),
      .gnt_idx_o(cpl_idx)
  );

  always_comb begin
    cpl_d.job_id     = JOB_ID_W'(cpl_idx);
    cpl_d.irq        = jinfo_q[cpl_idx].irq;
    cpl_d.out_bytes  = jbytes_q[cpl_idx];
    cpl_d.cpl.queue  = jinfo_q[cpl_idx].queue;
    cpl_d.cpl.sq_idx = jinfo_q[cpl_idx].sq_idx;
    cpl_d.cpl.tag    = jinfo_q[cpl_idx].tag;
    cpl_d.cpl.status = (jwerr_q[cpl_idx] || b_werr[cpl_idx]) ? ST_WRITE_BUS : jst_q[cpl_idx];
    cpl_d.cpl.detail = jdet_q[cpl_idx];
  end

  hce_skid_buf #(
      .WIDTH($bits(hce_job_cpl_t))
  ) u_cpl_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_go),
      .in_ready_o (cpl_skid_ready),
      .in_data_i  (cpl_d),
      .out_valid_o(job_cpl_valid_o),
      .out_ready_i(job_cpl_ready_i),
      .out_data_o (job_cpl_o)
  );

  // Fields observed only by the bound checkers, job-id bits above the window size, and the
  // out_len field (the engine's concern: the write DMA writes what the engine sends).
  logic unused_wdma;
  assign unused_wdma = ^{cpl_gnt, b_i.resp[0], b_i.id, jt_wr_entry_i.out_len, jt_wr_job_id_i,
                        close_job, b_job, spill_b_i.resp[0], spill_b_i.id,
                        iw.data[WORD_W-1:ADDR_W+CORE_ID_W]};

endmodule
