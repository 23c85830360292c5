// hce_scrub_ctl: background scrub controller for one SECDED RAM (hce_ecc_ram_1p / _2p).
// Function : walks the addresses 0..DEPTH-1 in order, one scrub read every ctrl_i.interval
//            cycles (0 reads as 1) while ctrl_i.enable is set. A corrected read result is
//            written back (wb_*) unless a user write to that address came between the scrub
//            read and the write-back; an uncorrectable one is reported (uncorr_o) and left in
//            place. rd_live_i (one bit per PARTS part of the word) tells, with the grant, which
//            parts hold live content; it is carried with the read, and a result is judged on
//            its live parts only (no write-back, no report without a live part in error);
//            rsp_scrub_o / rsp_live_o give the owner the tag of the result in its cycle. With
//            INIT = 1 it first writes zero to every address through the write-back port after
//            reset (init_done_o low until the last one is granted).
// Latency  : the read result is expected RSP_LAT cycles after rd_gnt_i; a write-back is
//            offered the cycle after its result; fixed_o and uncorr_o pulse one cycle after the
//            write-back grant and the result. Up to one scrub read per cycle (interval 1).
// Handshake: rd_req_o and wb_req_o are offers, taken by rd_gnt_i / wb_gnt_i when the owner has
//            a free port cycle. rd_req_o drops when enable drops; a write-back offer is
//            withdrawn when a user write cancels it. Both come from flops (rd_req_o also from
//            ctrl_i.enable). The owner grants no scrub read of an address written in the same
//            cycle and no write-back of an address read by a user in the same cycle.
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
    // User writes on the RAM's write port
    input  logic                             usr_wr_en_i,    // a user write in this cycle
    input  logic            [RAM_ADDR_W-1:0] usr_wr_addr_i,  // its address
    // Write-back slot on the RAM's write port
    output logic                             wb_req_o,       // write-back or init write due
    output logic            [RAM_ADDR_W-1:0] wb_addr_o,      // its address
    output logic            [    DATA_W-1:0] wb_data_o,      // its data
    input  logic                             wb_gnt_i,       // written in this cycle
    // Results
    output logic                             fixed_o,        // pulse: word corrected in the RAM
    output logic                             uncorr_o,       // pulse: uncorrectable word found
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
  logic [RAM_ADDR_W-1:0] fl_addr_q                                                      [RSP_LAT];
  logic [     PARTS-1:0] fl_live_q                                                      [RSP_LAT];
  logic                  res_stale;
  logic                  res_fix;
  logic                  res_corr;  // a live part was corrected
  logic                  res_uncorr;  // a live part is uncorrectable
  logic                  res_scrub;  // this cycle's result is the oldest read in flight
  // Write-back queue (oldest first); an entry cancelled by a user write stays allocated,
  // not alive, until it reaches the head
  logic [      WB_N-1:0] wb_vld_q;
  logic [      WB_N-1:0] wb_vld_d;
  logic [RAM_ADDR_W-1:0] wb_addr_q                                                      [   WB_N];
  logic [    DATA_W-1:0] wb_data_q                                                      [   WB_N];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_vld_q   <= '0;
      fl_stale_q <= '0;
    end else begin
      fl_vld_q   <= fl_vld_d;
      fl_stale_q <= fl_stale_d;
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
  assign wb_req_o    = init_q | ((wb_cnt_q != '0) & wb_head);
  assign wb_addr_o   = init_q ? init_ptr_q : wb_addr_q[wb_rd_q];
  assign wb_data_o   = init_q ? '0 : wb_data_q[wb_rd_q];

  // ---------------------------------------------------------------------------------------------
  // Control state and result pulses
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wait_q   <= '0;
      fixed_q  <= 1'b0;
      uncorr_q <= 1'b0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wait_q   <= wait_d;
      fixed_q  <= wb_gnt_i & ~init_q & (wb_cnt_q != '0) & wb_head;
      uncorr_q <= res_scrub & res_uncorr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_scrub && res_uncorr) begin
      uncorr_addr_q <= fl_addr_q[RSP_LAT-1];
    end
  end

  assign rsp_scrub_o   = fl_vld_q[RSP_LAT-1];
  assign rsp_live_o    = fl_live_q[RSP_LAT-1];
  assign fixed_o       = fixed_q;
  assign uncorr_o      = uncorr_q;
  assign uncorr_addr_o = uncorr_addr_q;

endmodule
