// hce_ecc_ram_2p: SECDED-protected two-port (1R1W) RAM on hce_tech_ram_2p.
// Function : writes are Hsiao-encoded (hce_secded_enc); reads are decoded and corrected
//            (hce_secded_dec) and registered. evt_o reports a corrected single-bit error
//            (corr) or a detected uncorrectable error (uncorr) with the read address, in the
//            cycle rd_valid_o is high. Injection: while inj_i.arm is high, the first write
//            after it rose has code bit inj_i.bit_a (and inj_i.bit_b when inj_i.dbl) inverted,
//            and inj_fired_o is high in that write's cycle; the injection then waits for arm
//            to go low before it can fire again. A write with inj_skip_i (the owner's scrub
//            write-back or initialization write) never takes it. Bit indexes >= CODE_W flip
//            nothing.
// Latency  : read data, rd_valid_o and evt_o 2 cycles after rd_en_i (RAM cycle, registered
//            decode). A write is visible to a read issued in the next cycle or later.
// Handshake: none; a read and a write may be issued every cycle, not to the same address in the
//            same cycle. Words must be written before they are read (the RAM has no reset).
module hce_ecc_ram_2p
  import hce_pkg::*;
#(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                          clk_i,        // clock
    input  logic                          rst_ni,       // asynchronous reset, active low
    // Write port
    input  logic                          wr_en_i,      // write enable
    input  logic         [RAM_ADDR_W-1:0] wr_addr_i,    // write address, < DEPTH
    input  logic         [    DATA_W-1:0] wr_data_i,    // write data
    // Read port
    input  logic                          rd_en_i,      // read enable
    input  logic         [RAM_ADDR_W-1:0] rd_addr_i,    // read address, < DEPTH
    output logic                          rd_valid_o,   // read data valid, 2 cycles after rd_en_i
    output logic         [    DATA_W-1:0] rd_data_o,    // corrected read data
    // Error injection and events
    input  hce_ecc_inj_t                  inj_i,        // injection request
    input  logic                          inj_skip_i,   // this cycle's write takes no injection
    output logic                          inj_fired_o,  // injection applied to this cycle's write
    output hce_ecc_evt_t                  evt_o         // error event of the read on rd_data_o
);

  localparam int unsigned CODE_W = hce_ecc_pkg::secded_code_w(DATA_W);
  localparam int unsigned INJ_IDX_W = $bits(inj_i.bit_a);
  localparam int unsigned EVT_ADDR_W = $bits(evt_o.addr);

  if (DATA_W < 1 || DATA_W > hce_ecc_pkg::SECDED_MAX_DATA_W) begin : gen_err_data_w
    $error("hce_ecc_ram_2p: DATA_W out of range");
  end
  if (CODE_W > (1 << INJ_IDX_W)) begin : gen_err_code_w
    $error("hce_ecc_ram_2p: code word wider than the injection bit index can address");
  end
  if (DEPTH < 2 || RAM_ADDR_W > EVT_ADDR_W) begin : gen_err_depth
    $error("hce_ecc_ram_2p: DEPTH must be at least 2 and fit the event address");
  end

  logic         [    CODE_W-1:0] wr_code;
  logic         [    CODE_W-1:0] wr_code_flip;
  logic         [    CODE_W-1:0] inj_mask;
  logic                          inj_fire;
  logic                          inj_done_q;
  logic                          inj_done_d;
  logic         [    CODE_W-1:0] rd_code_s1;
  logic                          rd_valid_s1_q;
  logic         [RAM_ADDR_W-1:0] rd_addr_s1_q;
  logic         [    DATA_W-1:0] rd_data_s1;
  logic                          rd_corr_s1;
  logic                          rd_uncorr_s1;
  logic                          rd_valid_s2_q;
  logic         [    DATA_W-1:0] rd_data_s2_q;
  hce_ecc_evt_t                  evt_s2_q;
  hce_ecc_evt_t                  evt_s2_d;

  // ---------------------------------------------------------------------------------------------
  // Write: encode and inject
  // ---------------------------------------------------------------------------------------------
  hce_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(wr_data_i),
      .code_o(wr_code)
  );

  assign inj_fire = inj_i.arm & ~inj_done_q & wr_en_i & ~inj_skip_i;

  always_comb begin
    for (int unsigned b = 0; b < CODE_W; b++) begin
      inj_mask[b] = (inj_i.bit_a == INJ_IDX_W'(b)) | (inj_i.dbl & (inj_i.bit_b == INJ_IDX_W'(b)));
    end
  end

  assign wr_code_flip = wr_code ^ (inj_fire ? inj_mask : '0);
  assign inj_fired_o  = inj_fire;

  // One injection per arm: done until arm is released.
  always_comb begin
    inj_done_d = inj_done_q;
    if (!inj_i.arm) begin
      inj_done_d = 1'b0;
    end else if (inj_fire) begin
      inj_done_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= inj_done_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------------------------
  hce_tech_ram_2p #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_code_flip),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_code_s1)
  );

  // ---------------------------------------------------------------------------------------------
  // Read: decode in the cycle after the RAM read, register the result
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_s1_q <= 1'b0;
      rd_valid_s2_q <= 1'b0;
    end else begin
      rd_valid_s1_q <= rd_en_i;
      rd_valid_s2_q <= rd_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_addr_s1_q <= rd_addr_i;
    end
  end

  hce_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i  (rd_code_s1),
      .data_o  (rd_data_s1),
      .corr_o  (rd_corr_s1),
      .uncorr_o(rd_uncorr_s1)
  );

  always_comb begin
    evt_s2_d        = evt_s2_q;
    evt_s2_d.corr   = 1'b0;
    evt_s2_d.uncorr = 1'b0;
    if (rd_valid_s1_q) begin
      evt_s2_d.corr   = rd_corr_s1;
      evt_s2_d.uncorr = rd_uncorr_s1;
      evt_s2_d.addr   = EVT_ADDR_W'(rd_addr_s1_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_s2_q <= '0;
    end else begin
      evt_s2_q <= evt_s2_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_s1_q) begin
      rd_data_s2_q <= rd_data_s1;
    end
  end

  assign rd_valid_o = rd_valid_s2_q;
  assign rd_data_o  = rd_data_s2_q;
  assign evt_o      = evt_s2_q;

endmodule
