// hce_pad_cnt: 128-bit message byte counter of one padding lane, with its base register.
// Function : counts the bytes a lane writes before its padding: a 64-bit adder per cycle on
//            the low word, the carry into the high word registered and added a cycle later
//            (carry_pending_o, so the length word waits for it). A start clears the count, a
//            rebase start loads the base (the count of the lane's last restore writes, kept
//            for CHAIN and TREE passes after the first), a resumed start keeps it. Restore
//            writes load the count and the base together.
// Latency  : the count includes an increment at the end of its cycle (the high word one
//            cycle later when the low word carries).
// Handshake: none; the controller sends restore writes only while the lane is held.
module hce_pad_cnt
  import hce_pkg::*;
(
    input  logic                clk_i,           // eclk
    input  logic                rst_ni,          // eclk reset, active low
    // Start of a job on the lane
    input  logic                clear_i,         // count from 0
    input  logic                rebase_i,        // count from the base
    // Restore writes
    input  logic                rs_lo_i,         // load bits 63:0 (count and base)
    input  logic                rs_hi_i,         // load bits 127:64 (count and base)
    input  logic [  WORD_W-1:0] rs_data_i,       // restore word
    // Increment
    input  logic                inc_en_i,        // add inc_i this cycle
    input  logic [         3:0] inc_i,           // 1..8 bytes
    // Count
    output logic [2*WORD_W-1:0] cnt_o,           // byte count
    output logic                carry_pending_o  // the high word is not final yet
);

  logic [WORD_W-1:0] cnt_lo_q;
  logic [WORD_W-1:0] cnt_hi_q;
  logic [WORD_W-1:0] base_lo_q;
  logic [WORD_W-1:0] base_hi_q;
  logic              carry_q;
  logic [  WORD_W:0] cnt_sum;

  assign cnt_sum = {1'b0, cnt_lo_q} + (WORD_W + 1)'(inc_i);

  // Control state: the carry is pending for exactly the cycle after a carrying increment (a
  // start never meets an increment: the lane is idle in its start cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= 1'b0;
    end else begin
      carry_q <= inc_en_i && cnt_sum[WORD_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_lo_i) begin
      base_lo_q <= rs_data_i;
    end
    if (rs_hi_i) begin
      base_hi_q <= rs_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rebase_i) begin
      cnt_lo_q <= base_lo_q;
      cnt_hi_q <= base_hi_q;
    end else if (clear_i) begin
      cnt_lo_q <= '0;
      cnt_hi_q <= '0;
    end else begin
      if (rs_lo_i) begin
        cnt_lo_q <= rs_data_i;
      end else if (inc_en_i) begin
        cnt_lo_q <= cnt_sum[WORD_W-1:0];
      end
      if (rs_hi_i) begin
        cnt_hi_q <= rs_data_i;
      end else if (carry_q) begin
        cnt_hi_q <= cnt_hi_q + 64'd1;
      end
    end
  end

  assign cnt_o           = {cnt_hi_q, cnt_lo_q};
  assign carry_pending_o = carry_q;

endmodule
