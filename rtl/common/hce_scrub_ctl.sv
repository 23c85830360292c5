// hce_scrub_ctl: background scrub controller for one SECDED RAM (hce_ecc_ram_1p / _2p).
// Function : walks the addresses 0..DEPTH-1 in order, one scrub read every ctrl_i.interval
//            cycles (0 reads as 1) while ctrl_i.enable is set. A corrected read result is
//            written back unless a user write to its address came between read and write-back.
//            rd_live_i (per part) tells, with the grant, which parts hold live content; a result
//            is judged on its live parts only. An uncorrectable live word is held (one held
//            find) and reported (uncorr_o) only when a user write or a dead scrub read ends its
//            content; a user read of it drops it (the job's record reports it). The last word a
//            user read as uncorrectable is job-seen: not held or reported until rewritten. A
//            find written in flight is reported at once, one found while another is held waits.
// Latency  : the read result is expected RSP_LAT cycles after rd_gnt_i; a write-back is
//            offered the cycle after its result; fixed_o one cycle after the write-back grant;
//            uncorr_o one or two cycles after its cause (a second report waits one cycle).
// Handshake: rd_req_o and wb_req_o are offers, taken by rd_gnt_i / wb_gnt_i in a free port
//            cycle; rd_req_o drops when enable drops; a write-back offer is withdrawn when a user
//            write cancels it. Both come from flops (rd_req_o also from ctrl_i.enable). The
//            owner grants no scrub read of an address written in the same cycle, no write-back
//            of an address read by a user in the same cycle, and gives usr_rd_* for every user
//            read in its grant cycle (never in a scrub read's cycle on one read port).
module hce_scrub_ctl
  import hce_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned DATA_W = 64,
    parameter int unsigned RSP_LAT = 2,
    parameter bit INIT = 1'b0,
    parameter int unsigned PARTS = 1,
    localparam int unsigned RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                             clk_i,          // RAM clock
    input  logic                             rst_ni,         // async reset, active low
    // Control
    input  hce_scrub_ctrl_t                  ctrl_i,         // enable and read interval
    output logic                             init_done_o,    // init sweep done (1 if INIT = 0)
    // Scrub read slot on the RAM's read port
    output logic                             rd_req_o,       // a scrub read is due
    output logic            [RAM_ADDR_W-1:0] rd_addr_o,      // its address
    input  logic                             rd_gnt_i,       // issued in this cycle
    input  logic            [     PARTS-1:0] rd_live_i,      // with the grant: live parts
    // Decoded result of a RAM read; taken RSP_LAT cycles after a scrub grant
    input  logic                             rsp_valid_i,    // RAM read result
    input  logic            [    DATA_W-1:0] rsp_data_i,     // corrected data
    input  logic            [     PARTS-1:0] rsp_corr_i,     // single-bit error, per part
    input  logic            [     PARTS-1:0] rsp_uncorr_i,   // uncorrectable error, per part
    output logic                             rsp_scrub_o,    // this cycle's result is a scrub's
    output logic            [     PARTS-1:0] rsp_live_o,     // ... its live parts
    // User reads and writes of the RAM, in their grant cycle
    input  logic                             usr_rd_en_i,    // a user read in this cycle
    input  logic            [RAM_ADDR_W-1:0] usr_rd_addr_i,  // its address
    input  logic                             usr_wr_en_i,    // a user write in this cycle
    input  logic            [RAM_ADDR_W-1:0] usr_wr_addr_i,  // its address
    // Write-back slot on the RAM's write port
    output logic                             wb_req_o,       // write-back or init write due
    output logic            [RAM_ADDR_W-1:0] wb_addr_o,      // its address
    output logic            [    DATA_W-1:0] wb_data_o,      // its data
    input  logic                             wb_gnt_i,       // written in this cycle
    // Results
    output logic                             fixed_o,        // pulse: word corrected in the RAM
    output logic                             uncorr_o,       // pulse: uncorrectable word report
    output logic            [RAM_ADDR_W-1:0] uncorr_addr_o   // its address
);

  // Write-back entries: one per read that can be in flight (grant to result) plus the one
  // whose result is being stored, so reads issue every cycle while the write port is busy.
  localparam int unsigned WB_N = RSP_LAT + 1;
  localparam int unsigned CNT_W = $clog2(WB_N + RSP_LAT + 1);
  localparam int unsigned WB_IDX_W = $clog2(WB_N);
  localparam logic [WB_IDX_W-1:0] WB_LAST = WB_IDX_W'(WB_N - 1);
  localparam logic [RAM_ADDR_W-1:0] LAST_ADDR = RAM_ADDR_W'(DEPTH - 1);

  if (DEPTH < 2) begin : gen_err_depth
    $error("hce_scrub_ctl: DEPTH must be at least 2");
  end
  if (DATA_W < 1) begin : gen_err_data_w
    $error("hce_scrub_ctl: DATA_W must be at least 1");
  end
  if (PARTS < 1) begin : gen_err_parts
    $error("hce_scrub_ctl: PARTS must be at least 1");
  end
  if (RSP_LAT < 1 || RSP_LAT > 4) begin : gen_err_lat
    $error("hce_scrub_ctl: RSP_LAT must be 1 to 4");
  end
  // While a write-back of address A is queued, at most RSP_LAT later addresses are read, so a
  // scrub read never meets the write-back of its own address when DEPTH > RSP_LAT.
  if (DEPTH <= RSP_LAT) begin : gen_err_depth_lat
    $error("hce_scrub_ctl: DEPTH must be greater than RSP_LAT");
  end

  // Walk and interval
  logic [RAM_ADDR_W-1:0] rd_ptr_q;
  logic [RAM_ADDR_W-1:0] rd_ptr_d;
  logic [          15:0] wait_q;
  logic [          15:0] wait_d;
  logic                  rd_take;
  logic                  room;
  // Reads in flight, stage k = k + 1 cycles after the grant
  logic [   RSP_LAT-1:0] fl_vld_q;
  logic [   RSP_LAT-1:0] fl_vld_d;
  logic [   RSP_LAT-1:0] fl_stale_q;
  logic [   RSP_LAT-1:0] fl_stale_d;
  logic [RAM_ADDR_W-1:0] fl_addr_q                                                       [RSP_LAT];
  logic [     PARTS-1:0] fl_live_q                                                       [RSP_LAT];
  logic                  res_stale;
  logic                  res_fix;
  logic                  res_corr;  // a live part was corrected
  logic                  res_uncorr;  // a live part is uncorrectable
  logic                  res_scrub;  // this cycle's result is the oldest read in flight
  // Held find and user reads of reads in flight
  logic [   RSP_LAT-1:0] fl_rd_q;  // a user read of the address after the scrub read
  logic [   RSP_LAT-1:0] fl_rd_d;
  logic [   RSP_LAT-1:0] fl_held_q;  // the address was the held find at the grant
  logic [   RSP_LAT-1:0] fl_held_d;
  logic                  res_find;  // a live uncorrectable result of a word not held
  logic                  res_user;  // ... that a user read after the scrub read
  logic                  res_hold;  // ... taken as the held find
  logic                  res_rep;  // ... reported at once
  logic                  hf_vld_q;
  logic                  hf_vld_d;
  logic [RAM_ADDR_W-1:0] hf_addr_q;
  logic [RAM_ADDR_W-1:0] hf_addr_d;
  logic                  hf_rd;  // a user read of the held word: dropped
  logic                  hf_rep;  // the held word is written or found dead: reported
  logic                  hf_free;  // no held find after this cycle's held-find events
  logic                  rep2_q;  // a second report of one cycle, out in the next
  logic                  rep2_d;
  logic [RAM_ADDR_W-1:0] rep2_addr_q;
  logic [RAM_ADDR_W-1:0] rep2_addr_d;
  logic                  uncorr_d;
  logic [RAM_ADDR_W-1:0] uncorr_addr_d;
  // User reads in flight and the last word a user read as uncorrectable (job-seen)
  logic [   RSP_LAT-1:0] ur_vld_q;
  logic [   RSP_LAT-1:0] ur_vld_d;
  logic [   RSP_LAT-1:0] ur_stale_q;  // the word was written after the user read
  logic [   RSP_LAT-1:0] ur_stale_d;
  logic [RAM_ADDR_W-1:0] ur_addr_q                                                       [RSP_LAT];
  logic                  ur_bad;  // this cycle's user result is uncorrectable, not stale
  logic                  js_vld_q;
  logic                  js_vld_d;
  logic [RAM_ADDR_W-1:0] js_addr_q;
  logic                  js_hit;  // this cycle's scrub result is of the job-seen word
  // Write-back queue (oldest first); an entry cancelled by a user write stays allocated,
  // not alive, until it reaches the head
  logic [      WB_N-1:0] wb_vld_q;
  logic [      WB_N-1:0] wb_vld_d;
  logic [RAM_ADDR_W-1:0] wb_addr_q                                                       [   WB_N];
  logic [    DATA_W-1:0] wb_data_q                                                       [   WB_N];
  logic [  WB_IDX_W-1:0] wb_wr_q;
  logic [  WB_IDX_W-1:0] wb_wr_d;
  logic [  WB_IDX_W-1:0] wb_rd_q;
  logic [  WB_IDX_W-1:0] wb_rd_d;
  logic [     CNT_W-1:0] wb_cnt_q;
  logic [     CNT_W-1:0] wb_cnt_d;
  logic                  wb_head;
  logic                  wb_pop;
  logic [     CNT_W-1:0] busy;
  // Initialization sweep
  logic                  init_q;
  logic                  init_d;
  logic [RAM_ADDR_W-1:0] init_ptr_q;
  logic [RAM_ADDR_W-1:0] init_ptr_d;
  // Result pulses
  logic                  fixed_q;
  logic                  uncorr_q;
  logic [RAM_ADDR_W-1:0] uncorr_addr_q;

  // ---------------------------------------------------------------------------------------------
  // Read offers: enabled, initialized, interval elapsed, and a write-back entry reserved for
  // every read in flight (busy counts stored entries and reads in flight).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    busy = '0;
    for (int unsigned k = 0; k < RSP_LAT; k++) begin
      busy += CNT_W'(fl_vld_q[k]);
    end
    busy += wb_cnt_q;
  end

  assign room      = (busy < CNT_W'(WB_N));
  assign rd_req_o  = ctrl_i.enable & ~init_q & (wait_q == '0) & room;
  assign rd_addr_o = rd_ptr_q;
  assign rd_take   = rd_req_o & rd_gnt_i;

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    wait_d   = wait_q;
    if (rd_take) begin
      rd_ptr_d = (rd_ptr_q == LAST_ADDR) ? '0 : rd_ptr_q + 1'b1;
      wait_d   = (ctrl_i.interval == '0) ? '0 : ctrl_i.interval - 1'b1;
    end else if (wait_q != '0) begin
      wait_d = wait_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reads in flight. A user write to the address of a read in flight (from its grant to its
  // result) makes the read's data stale: its write-back would overwrite newer data.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    fl_vld_d      = '0;
    fl_stale_d    = '0;
    fl_vld_d[0]   = rd_take;
    fl_stale_d[0] = usr_wr_en_i & (usr_wr_addr_i == rd_ptr_q);
    for (int unsigned k = 1; k < RSP_LAT; k++) begin
      fl_vld_d[k]   = fl_vld_q[k-1];
      fl_stale_d[k] = fl_stale_q[k-1] | (usr_wr_en_i & (usr_wr_addr_i == fl_addr_q[k-1]));
    end
  end

  // A user read of the address after the scrub read and before any write of it sees the same
  // uncorrectable word, so its job reports it; the scrubber drops that find. A read of the held
  // word marks the read in flight so that its result is not taken as a new find.
  always_comb begin
    fl_rd_d      = '0;
    fl_held_d    = '0;
    fl_rd_d[0]   = usr_rd_en_i & (usr_rd_addr_i == rd_ptr_q);
    fl_held_d[0] = rd_take & hf_vld_q & (hf_addr_q == rd_ptr_q);
    for (int unsigned k = 1; k < RSP_LAT; k++) begin
      fl_rd_d[k] = fl_rd_q[k-1] |
          (usr_rd_en_i & (usr_rd_addr_i == fl_addr_q[k-1]) & ~fl_stale_q[k-1]);
      fl_held_d[k] = fl_held_q[k-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_vld_q   <= '0;
      fl_stale_q <= '0;
      fl_rd_q    <= '0;
      fl_held_q  <= '0;
    end else begin
      fl_vld_q   <= fl_vld_d;
      fl_stale_q <= fl_stale_d;
      fl_rd_q    <= fl_rd_d;
      fl_held_q  <= fl_held_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take) begin
      fl_addr_q[0] <= rd_ptr_q;
      fl_live_q[0] <= rd_live_i;
    end
    for (int unsigned k = 1; k < RSP_LAT; k++) begin
      if (fl_vld_q[k-1]) begin
        fl_addr_q[k] <= fl_addr_q[k-1];
        fl_live_q[k] <= fl_live_q[k-1];
      end
    end
  end

  // User reads in flight: a result with an uncorrectable part of a word not written since the
  // read makes the word job-seen (the job's record reports it).
  always_comb begin
    ur_vld_d      = '0;
    ur_stale_d    = '0;
    ur_vld_d[0]   = usr_rd_en_i;
    ur_stale_d[0] = 1'b0;
    for (int unsigned k = 1; k < RSP_LAT; k++) begin
      ur_vld_d[k]   = ur_vld_q[k-1];
      ur_stale_d[k] = ur_stale_q[k-1] | (usr_wr_en_i & (usr_wr_addr_i == ur_addr_q[k-1]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ur_vld_q   <= '0;
      ur_stale_q <= '0;
    end else begin
      ur_vld_q   <= ur_vld_d;
      ur_stale_q <= ur_stale_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (usr_rd_en_i) begin
      ur_addr_q[0] <= usr_rd_addr_i;
    end
    for (int unsigned k = 1; k < RSP_LAT; k++) begin
      if (ur_vld_q[k-1]) begin
        ur_addr_q[k] <= ur_addr_q[k-1];
      end
    end
  end

  assign ur_bad = rsp_valid_i & ur_vld_q[RSP_LAT-1] & (|rsp_uncorr_i) & ~ur_stale_q[RSP_LAT-1] &
      ~(usr_wr_en_i & (usr_wr_addr_i == ur_addr_q[RSP_LAT-1]));

  // The result is judged on the parts that were live at the grant: a part without live content
  // is rewritten before any user reads it, so its errors are neither repaired nor reported.
  assign res_scrub = rsp_valid_i & fl_vld_q[RSP_LAT-1];
  assign res_corr = |(rsp_corr_i & fl_live_q[RSP_LAT-1]);
  assign res_uncorr = |(rsp_uncorr_i & fl_live_q[RSP_LAT-1]);

  // The result arrives with the last stage; a user write in that same cycle also cancels.
  assign res_stale = fl_stale_q[RSP_LAT-1] |
      (usr_wr_en_i & (usr_wr_addr_i == fl_addr_q[RSP_LAT-1]));
  assign res_fix = res_scrub & res_corr & ~res_uncorr & ~res_stale;

  // ---------------------------------------------------------------------------------------------
  // Write-back queue. The head is offered while it is alive, so an offer stays stable until it
  // is granted or cancelled; a cancelled head is dropped without an offer. An entry is
  // cancelled when a user writes its address (the owner grants no write-back in a cycle with a
  // user write, so a cancel never meets a grant).
  // ---------------------------------------------------------------------------------------------
  assign wb_head = wb_vld_q[wb_rd_q];
  assign wb_pop = (wb_cnt_q != '0) & (~wb_head | (wb_gnt_i & ~init_q));

  always_comb begin
    wb_vld_d = wb_vld_q;
    for (int unsigned i = 0; i < WB_N; i++) begin
      if (usr_wr_en_i && (usr_wr_addr_i == wb_addr_q[i])) begin
        wb_vld_d[i] = 1'b0;
      end
    end
    if (wb_pop) begin
      wb_vld_d[wb_rd_q] = 1'b0;
    end
    if (res_fix) begin
      wb_vld_d[wb_wr_q] = 1'b1;
    end
  end

  always_comb begin
    wb_wr_d  = wb_wr_q;
    wb_rd_d  = wb_rd_q;
    wb_cnt_d = wb_cnt_q;
    if (res_fix) begin
      wb_wr_d = (wb_wr_q == WB_LAST) ? '0 : wb_wr_q + 1'b1;
    end
    if (wb_pop) begin
      wb_rd_d = (wb_rd_q == WB_LAST) ? '0 : wb_rd_q + 1'b1;
    end
    if (res_fix && !wb_pop) begin
      wb_cnt_d = wb_cnt_q + 1'b1;
    end else if (wb_pop && !res_fix) begin
      wb_cnt_d = wb_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_vld_q <= '0;
      wb_wr_q  <= '0;
      wb_rd_q  <= '0;
      wb_cnt_q <= '0;
    end else begin
      wb_vld_q <= wb_vld_d;
      wb_wr_q  <= wb_wr_d;
      wb_rd_q  <= wb_rd_d;
      wb_cnt_q <= wb_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_fix) begin
      wb_addr_q[wb_wr_q] <= fl_addr_q[RSP_LAT-1];
      wb_data_q[wb_wr_q] <= rsp_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Initialization sweep: zero (a valid code word) to every address, one per granted cycle.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    init_d     = init_q;
    init_ptr_d = init_ptr_q;
    if (init_q && wb_gnt_i) begin
      init_ptr_d = init_ptr_q + 1'b1;
      if (init_ptr_q == LAST_ADDR) begin
        init_d     = 1'b0;
        init_ptr_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= INIT;
      init_ptr_q <= '0;
    end else begin
      init_q     <= init_d;
      init_ptr_q <= init_ptr_d;
    end
  end

  assign init_done_o = ~init_q;
  assign wb_req_o = init_q | ((wb_cnt_q != '0) & wb_head);
  assign wb_addr_o = init_q ? init_ptr_q : wb_addr_q[wb_rd_q];
  assign wb_data_o = init_q ? '0 : wb_data_q[wb_rd_q];

  // ---------------------------------------------------------------------------------------------
  // Held find. A live uncorrectable result of a word that is not the held find is dropped when
  // a user read it after the scrub read (that job's completion reports it), reported at once
  // when the word was written meanwhile (its content is gone), held when no other find is held,
  // and else left: the word stays in error and a later pass finds it again. The held find is
  // dropped when a user reads the word, and reported when a user writes it or a scrub read
  // finds it without live content (no job can read it any more). A user read never shares a
  // cycle with a scrub read (one read port); a user read beside a user write of its address
  // sees the old word (read first), so the read wins.
  // ---------------------------------------------------------------------------------------------
  assign js_hit = js_vld_q & (js_addr_q == fl_addr_q[RSP_LAT-1]);
  assign res_find = res_scrub & res_uncorr & ~fl_held_q[RSP_LAT-1] & ~js_hit;
  assign res_user = fl_rd_q[RSP_LAT-1] |
      (usr_rd_en_i & (usr_rd_addr_i == fl_addr_q[RSP_LAT-1]) & ~fl_stale_q[RSP_LAT-1]);
  assign hf_rd = hf_vld_q & ((usr_rd_en_i & (usr_rd_addr_i == hf_addr_q)) |
      (ur_bad & (ur_addr_q[RSP_LAT-1] == hf_addr_q)));
  assign hf_rep = hf_vld_q & ~hf_rd & ((usr_wr_en_i & (usr_wr_addr_i == hf_addr_q)) |
      (rd_take & (hf_addr_q == rd_ptr_q) & ~|rd_live_i));
  assign hf_free = ~hf_vld_q | hf_rd | hf_rep;
  assign res_hold = res_find & ~res_user & ~res_stale & hf_free;
  assign res_rep = res_find & ~res_user & res_stale;

  always_comb begin
    hf_vld_d  = hf_vld_q & ~hf_rd & ~hf_rep;
    hf_addr_d = hf_addr_q;
    if (res_hold) begin
      hf_vld_d  = 1'b1;
      hf_addr_d = fl_addr_q[RSP_LAT-1];
    end
  end

  // Job-seen word: set by an uncorrectable user result, cleared when a user writes the word or
  // a scrub read finds it without live content; a scrub find of it is the job's, not reported.
  always_comb begin
    js_vld_d = js_vld_q;
    if (js_vld_q && ((usr_wr_en_i && (usr_wr_addr_i == js_addr_q)) ||
                     (rd_take && (js_addr_q == rd_ptr_q) && !(|rd_live_i)))) begin
      js_vld_d = 1'b0;
    end
    if (ur_bad) begin
      js_vld_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      js_vld_q <= 1'b0;
    end else begin
      js_vld_q <= js_vld_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ur_bad) begin
      js_addr_q <= ur_addr_q[RSP_LAT-1];
    end
  end

  // Reports: the held find's and a written result's can fall in one cycle; the second waits one
  // cycle in rep2. Each result is reported at most once and one find is held, so at most one
  // report per cycle is added over any run of cycles plus one: rep2 is free whenever two come.
  always_comb begin
    uncorr_d      = 1'b0;
    uncorr_addr_d = uncorr_addr_q;
    rep2_d        = 1'b0;
    rep2_addr_d   = rep2_addr_q;
    if (rep2_q) begin
      uncorr_d      = 1'b1;
      uncorr_addr_d = rep2_addr_q;
      if (hf_rep) begin
        rep2_d      = 1'b1;
        rep2_addr_d = hf_addr_q;
      end else if (res_rep) begin
        rep2_d      = 1'b1;
        rep2_addr_d = fl_addr_q[RSP_LAT-1];
      end
    end else if (hf_rep) begin
      uncorr_d      = 1'b1;
      uncorr_addr_d = hf_addr_q;
      if (res_rep) begin
        rep2_d      = 1'b1;
        rep2_addr_d = fl_addr_q[RSP_LAT-1];
      end
    end else if (res_rep) begin
      uncorr_d      = 1'b1;
      uncorr_addr_d = fl_addr_q[RSP_LAT-1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Control state and result pulses
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wait_q   <= '0;
      fixed_q  <= 1'b0;
      uncorr_q <= 1'b0;
      hf_vld_q <= 1'b0;
      rep2_q   <= 1'b0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wait_q   <= wait_d;
      fixed_q  <= wb_gnt_i & ~init_q & (wb_cnt_q != '0) & wb_head;
      uncorr_q <= uncorr_d;
      hf_vld_q <= hf_vld_d;
      rep2_q   <= rep2_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (uncorr_d) begin
      uncorr_addr_q <= uncorr_addr_d;
    end
    if (res_hold) begin
      hf_addr_q <= hf_addr_d;
    end
    if (rep2_d) begin
      rep2_addr_q <= rep2_addr_d;
    end
  end

  assign rsp_scrub_o   = fl_vld_q[RSP_LAT-1];
  assign rsp_live_o    = fl_live_q[RSP_LAT-1];
  assign fixed_o       = fixed_q;
  assign uncorr_o      = uncorr_q;
  assign uncorr_addr_o = uncorr_addr_q;

endmodule
