// hce_scrub_chk: checker of hce_scrub_ctl and of the owner's side of its slots (concurrent SVA).
// Function : grants only to offers; the owner grants no write-back in a cycle with a user
//            write and no scrub read of the address written in that cycle; a scrub read and a
//            write-back never of one address in one cycle; a RAM result RSP_LAT cycles after
//            each read grant, tagged rsp_scrub_o exactly then, with the live parts of the
//            grant on rsp_live_o; a read offer held with its address until granted or
//            disabled; a write-back offer held with its address and data until granted or
//            cancelled by a user write; addresses below DEPTH; no scrub read before the
//            initialization is done; fixed_o only after a write-back; uncorr_o only after a
//            report (the held find written or found dead, or a find reported at once); a find
//            is held or reported only for an uncorrectable live part; a result without a live
//            part in error queues no write-back; no user read beside a scrub read; never
//            three reports due in one cycle.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_scrub_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned DATA_W = 64,
    parameter int unsigned RSP_LAT = 2,
    parameter int unsigned PARTS = 1,
    localparam int unsigned RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk_i,          // RAM clock
    input logic                  rst_ni,         // reset, active low
    input logic                  enable_i,       // scrub enable
    input logic                  init_done_i,    // initialization done
    input logic                  rd_req_i,       // scrub read offer
    input logic [RAM_ADDR_W-1:0] rd_addr_i,      // its address
    input logic                  rd_gnt_i,       // scrub read issued
    input logic                  rsp_valid_i,    // RAM read result
    input logic [     PARTS-1:0] rsp_corr_i,     // corrected parts
    input logic [     PARTS-1:0] rsp_uncorr_i,   // uncorrectable parts
    input logic [     PARTS-1:0] rd_live_i,      // live parts at the grant
    input logic                  rsp_scrub_i,    // the result is a scrub read's
    input logic [     PARTS-1:0] rsp_live_i,     // ... its live parts
    input logic                  res_fix_i,      // a write-back is queued
    input logic                  usr_rd_en_i,    // user read
    input logic                  usr_wr_en_i,    // user write
    input logic [RAM_ADDR_W-1:0] usr_wr_addr_i,  // its address
    input logic                  wb_req_i,       // write-back offer
    input logic [RAM_ADDR_W-1:0] wb_addr_i,      // its address
    input logic [    DATA_W-1:0] wb_data_i,      // its data
    input logic                  wb_gnt_i,       // write-back written
    input logic                  fixed_i,        // corrected word written back
    input logic                  uncorr_i,       // uncorrectable word report
    input logic                  res_hold_i,     // a find is taken as the held find
    input logic                  res_rep_i,      // a find is reported at once
    input logic                  hf_rep_i,       // the held find is reported
    input logic                  rep2_i          // a report waits one cycle
);

  logic [RSP_LAT-1:0] gnt_sr_q;

  // Read grants shifted by the result latency.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_sr_q <= '0;
    end else begin
      gnt_sr_q <= RSP_LAT'({gnt_sr_q, rd_req_i & rd_gnt_i});
    end
  end

  a_rd_gnt_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_gnt_i |-> rd_req_i)
  else $error("hce_scrub_chk: scrub read granted without an offer");

  a_wb_gnt_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_gnt_i |-> wb_req_i)
  else $error("hce_scrub_chk: write-back granted without an offer");

  a_wb_gnt_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_gnt_i |-> !usr_wr_en_i)
  else $error("hce_scrub_chk: write-back granted in a cycle with a user write");

  a_rd_gnt_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt_i && usr_wr_en_i |-> usr_wr_addr_i != rd_addr_i)
  else $error("hce_scrub_chk: scrub read of the address written in the same cycle");

  a_rd_wb_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt_i && wb_gnt_i |-> rd_addr_i != wb_addr_i)
  else $error("hce_scrub_chk: scrub read and write-back of one address in one cycle");

  a_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_sr_q[RSP_LAT-1] |-> rsp_valid_i)
  else $error("hce_scrub_chk: no RAM result %0d cycles after a scrub read", RSP_LAT);

  a_rsp_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_scrub_i == gnt_sr_q[RSP_LAT-1])
  else $error("hce_scrub_chk: rsp_scrub_o not %0d cycles after the scrub read", RSP_LAT);

  // The live parts sampled at the grant come out with the result.
  logic [PARTS-1:0] live_sr_q[RSP_LAT];

  always_ff @(posedge clk_i) begin
    live_sr_q[0] <= rd_live_i;
    for (int unsigned k = 1; k < RSP_LAT; k++) begin
      live_sr_q[k] <= live_sr_q[k-1];
    end
  end

  a_rsp_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_scrub_i |-> rsp_live_i == live_sr_q[RSP_LAT-1])
  else $error("hce_scrub_chk: rsp_live_o is not the live mask of the read's grant");

  a_dead_no_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_fix_i |-> rsp_valid_i && rsp_scrub_i && ((rsp_corr_i & rsp_live_i) != '0))
  else $error("hce_scrub_chk: write-back queued for a result without a corrected live part");

  a_rd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i && !rd_gnt_i |=> (rd_req_i || !enable_i) && $stable(
      rd_addr_i
  ))
  else $error("hce_scrub_chk: scrub read offer dropped or changed before its grant");

  a_wb_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_req_i && !wb_gnt_i && !usr_wr_en_i |=> wb_req_i && $stable(
      wb_addr_i
  ) && $stable(
      wb_data_i
  ))
  else $error("hce_scrub_chk: write-back offer dropped or changed before its grant");

  a_rd_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i |-> 32'(rd_addr_i) < DEPTH)
  else $error("hce_scrub_chk: scrub read address out of range");

  a_wb_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_req_i |-> 32'(wb_addr_i) < DEPTH)
  else $error("hce_scrub_chk: write-back address out of range");

  a_no_read_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i |-> !rd_req_i)
  else $error("hce_scrub_chk: scrub read offered before the initialization is done");

  a_fixed_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fixed_i |-> $past(
      wb_req_i && wb_gnt_i && init_done_i
  ))
  else $error("hce_scrub_chk: fixed_o without a write-back");

  a_uncorr_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uncorr_i |-> $past(
      hf_rep_i || res_rep_i || rep2_i
  ))
  else $error("hce_scrub_chk: uncorr_o without a report");

  a_find_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_hold_i || res_rep_i |-> rsp_valid_i && rsp_scrub_i && ((rsp_uncorr_i & rsp_live_i) != '0))
  else $error("hce_scrub_chk: find held or reported without an uncorrectable live part");

  a_rep_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rep2_i && hf_rep_i && res_rep_i))
  else $error("hce_scrub_chk: three reports due in one cycle");

  a_usr_rd_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(usr_rd_en_i && rd_gnt_i))
  else $error("hce_scrub_chk: user read and scrub read in one cycle");

endmodule
