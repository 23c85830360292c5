// hce_ras_lock: security locks of the CSR block (aclk): REG_LOCK and REG_LOCK_CNT.
// Function : inj_en_i is the SoC life-cycle controller's injection enable, synchronized to aclk
//            in hce_cdc (reset value 0: injection disabled until the synchronized input is
//            high). REG_LOCK [0] INJ_LOCK and [1] KEY_CSR_LOCK are write-1-to-set, sticky until
//            reset (a write of 0 has no effect); [8] reads the synchronized inj_en_i, [9]
//            inj_allow_o. inj_allow_o = synchronized inj_en_i and not INJ_LOCK. REG_LOCK_CNT
//            counts refused injection register writes [15:0] and refused CSR key operations
//            [31:16], each saturating; any write clears both halves (refusals of that cycle
//            are dropped).
// Latency  : inj_en_i to inj_allow_o combinational; a REG_LOCK write acts at the next edge;
//            counters count in the cycle after the refusal pulse.
// Handshake: wr_lock_i and wr_cnt_i are one-cycle write strobes; refusal inputs are pulses of
//            this clock; outputs are levels from flops (inj_lock_o feeds the engine domain's
//            synchronizer directly).
module hce_ras_lock (
    input  logic        clk_i,          // aclk
    input  logic        rst_ni,         // reset, active low
    // Life-cycle input, synchronized to clk_i
    input  logic        inj_en_i,       // injection enabled by the life cycle
    // Register port
    input  logic        wr_lock_i,      // write of REG_LOCK
    input  logic        wr_cnt_i,       // write of REG_LOCK_CNT
    input  logic [31:0] wdata_i,        // write data
    input  logic [ 3:0] wstrb_i,        // byte strobes
    output logic [31:0] lock_rd_o,      // REG_LOCK read value
    output logic [31:0] cnt_rd_o,       // REG_LOCK_CNT read value
    // Refusals
    input  logic        inj_refused_i,  // an injection register write was ignored
    input  logic        key_refused_i,  // a CSR key load or zeroize was refused
    // Lock levels
    output logic        inj_allow_o,    // aclk copy of the injection registers may act
    output logic        inj_lock_o,     // INJ_LOCK, to the engine domain's synchronizer
    output logic        key_csr_lock_o  // KEY_CSR_LOCK, to the key-load arbiter
);

  localparam int unsigned CNT_W = 16;

  logic             inj_en_s;
  logic             inj_lock_q;
  logic             key_lock_q;
  logic [CNT_W-1:0] inj_cnt_q;
  logic [CNT_W-1:0] key_cnt_q;

  assign inj_en_s = inj_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_lock_q <= 1'b0;
      key_lock_q <= 1'b0;
    end else if (wr_lock_i && wstrb_i[0]) begin
      inj_lock_q <= inj_lock_q || wdata_i[0];
      key_lock_q <= key_lock_q || wdata_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_cnt_q <= '0;
      key_cnt_q <= '0;
    end else if (wr_cnt_i) begin
      inj_cnt_q <= '0;
      key_cnt_q <= '0;
    end else begin
      if (inj_refused_i && (inj_cnt_q != '1)) begin
        inj_cnt_q <= inj_cnt_q + 1'b1;
      end
      if (key_refused_i && (key_cnt_q != '1)) begin
        key_cnt_q <= key_cnt_q + 1'b1;
      end
    end
  end

  assign inj_allow_o    = inj_en_s && !inj_lock_q;
  assign inj_lock_o     = inj_lock_q;
  assign key_csr_lock_o = key_lock_q;
  assign lock_rd_o      = {22'b0, inj_allow_o, inj_en_s, 6'b0, key_lock_q, inj_lock_q};

  // Only REG_LOCK's bits 1:0 and byte 0's strobe are written.
  logic unused_wr;
  assign unused_wr = ^{wdata_i[31:2], wstrb_i[3:1]};
  assign cnt_rd_o  = {key_cnt_q, inj_cnt_q};

endmodule
