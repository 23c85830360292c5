// hce_qm_desc_buf: SECDED descriptor prefetch buffer of the queue manager.
// Function : NUM_QUEUES * PREFETCH_PER_QUEUE descriptor slots (slot = queue * PREFETCH + i).
//            A descriptor is BEATS = 512 / AXI_DATA_W bus beats; beat b of every slot lives in
//            bank b (one hce_ecc_ram_2p per beat), so the R channel writes one beat per cycle
//            and the launch stage reads a whole descriptor in one access. Injection: inj_i is
//            offered to all banks from the cycle after arm rose until the first beat write
//            while armed; that write (in whichever bank) takes the flip, so one arm corrupts
//            exactly one stored word. inj_open_o (flops only) is high in every cycle in which a
//            beat write may take the flip, for the bypass of the launch stage. evt_o merges the
//            banks' events (address = slot * BEATS + lowest bank with an event), registered.
//            hce_scrub_ctl scrubs whole slots in cycles without a descriptor read (write-back in
//            cycles without a beat write); its reads never reach rd_valid_o.
// Latency  : rd_valid_o, rd_desc_o and rd_uncorr_o 2 cycles after rd_en_i; evt_o 3 cycles.
//            A beat written in cycle t is readable by a read issued in cycle t+1. The
//            injection fires at the earliest one cycle after arm rose.
// Handshake: none; one beat write and one descriptor read per cycle, never to the same slot.
module hce_qm_desc_buf
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES         = 8,
    parameter  int unsigned PREFETCH_PER_QUEUE = 4,
    parameter  int unsigned AXI_DATA_W         = 128,
    localparam int unsigned BEATS              = DESC_W / AXI_DATA_W,
    localparam int unsigned BEAT_W             = $clog2(BEATS),
    localparam int unsigned DEPTH              = NUM_QUEUES * PREFETCH_PER_QUEUE,
    localparam int unsigned SLOT_W             = $clog2(DEPTH)
) (
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Beat write from the R channel
    input logic wr_valid_i,  // write one beat
    input logic [SLOT_W-1:0] wr_slot_i,  // descriptor slot
    input logic [BEAT_W-1:0] wr_beat_i,  // beat index within the descriptor
    input logic [AXI_DATA_W-1:0] wr_data_i,  // beat data
    // Descriptor read
    input logic rd_en_i,  // read one descriptor
    input logic [SLOT_W-1:0] rd_slot_i,  // descriptor slot
    output logic rd_valid_o,  // read data valid
    output hce_desc_t rd_desc_o,  // corrected descriptor
    output logic rd_uncorr_o,  // uncorrectable error in any beat
    // RAS
    input hce_ecc_inj_t inj_i,  // injection request
    output logic inj_fired_o,  // injection applied to this cycle's write
    output logic inj_open_o,  // a write in this cycle may take it
    output hce_ecc_evt_t evt_o,  // merged error event, registered
    input hce_scrub_ctrl_t scrub_i,  // background scrub control
    output logic scrub_uncorr_o,  // uncorrectable slot found
    output logic [15:0] scrub_uncorr_addr_o  // its first word (slot * BEATS)
);

  if (BEATS * AXI_DATA_W != DESC_W || BEATS < 2) begin : gen_err_beats
    $error("hce_qm_desc_buf: AXI_DATA_W must divide the descriptor into at least 2 beats");
  end
  if (SLOT_W + BEAT_W > 16) begin : gen_err_addr
    $error("hce_qm_desc_buf: event address does not fit 16 bits");
  end

  logic         [ BEATS-1:0]                 bank_wr_en;
  logic         [ BEATS-1:0]                 bank_rd_valid;
  logic         [ BEATS-1:0][AXI_DATA_W-1:0] bank_rd_data;
  logic         [ BEATS-1:0]                 bank_fired;
  hce_ecc_evt_t [ BEATS-1:0]                 bank_evt;
  logic         [ BEATS-1:0]                 bank_corr;
  logic         [ BEATS-1:0]                 bank_uncorr;
  hce_ecc_inj_t                              bank_inj;
  logic                                      inj_arm_q;  // arm in the previous cycle
  logic                                      inj_used_q;
  logic                                      inj_used_d;
  hce_ecc_evt_t                              evt_q;
  hce_ecc_evt_t                              evt_d;
  // Scrubber: whole slots (all banks at one address). Beats written since reset are tracked
  // per bank: the RAM has no reset, and a scrub read of a never-written beat would report its
  // power-up contents, so such a beat's events are dropped.
  logic                                      scr_rd_req;
  logic         [SLOT_W-1:0]                 scr_rd_addr;
  logic                                      scr_rd_gnt;
  logic                                      scr_rsp_scrub;  // this result is a scrub read's
  logic                                      scr_wb_req;
  logic         [SLOT_W-1:0]                 scr_wb_addr;
  logic         [ BEATS-1:0][AXI_DATA_W-1:0] scr_wb_data;
  logic                                      scr_wb_gnt;
  logic         [SLOT_W-1:0]                 scr_uncorr_slot;
  logic         [ BEATS-1:0][     DEPTH-1:0] beat_seen_q;
  logic         [ BEATS-1:0]                 scr_live;  // beats written since reset, at the grant
  logic         [ BEATS-1:0]                 scr_rsp_live;
  logic         [ BEATS-1:0]                 bank_keep;  // bank event of a user or seen read
  logic         [SLOT_W-1:0]                 bank_rd_addr;
  logic         [SLOT_W-1:0]                 bank_wr_addr;

  // One injected word per arm: the gate opens in the cycle after arm rose, closes at the first
  // beat write while armed and opens again after the CSR drops arm. The registered arm lets
  // inj_open_o come from flops only; a flip needs the arm of this cycle as well.
  assign inj_open_o = inj_arm_q & ~inj_used_q;

  // A scrub write-back never takes the flip: injection targets the next beat write. The gate
  // uses the write-back offer (a flop) so that no grant logic lies on the injection path.
  always_comb begin
    bank_inj     = inj_i;
    bank_inj.arm = inj_i.arm & inj_open_o & ~scr_wb_req;
  end

  // ---------------------------------------------------------------------------------------------
  // Scrubber slots: reads only without a descriptor read, write-backs only without a beat write
  // ---------------------------------------------------------------------------------------------
  assign scr_rd_gnt   = scr_rd_req && !rd_en_i && !(wr_valid_i && (wr_slot_i == scr_rd_addr));
  // A write-back waits for a cycle with neither a beat write nor a descriptor read (no address
  // compare on the path from the launch stage's read into the banks' write enables).
  assign scr_wb_gnt   = scr_wb_req && !wr_valid_i && !rd_en_i;
  assign bank_rd_addr = rd_en_i ? rd_slot_i : scr_rd_addr;
  assign bank_wr_addr = wr_valid_i ? wr_slot_i : scr_wb_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_seen_q <= '0;
    end else begin
      for (int b = 0; b < BEATS; b++) begin
        if (wr_valid_i && (wr_beat_i == BEAT_W'(b))) begin
          beat_seen_q[b][wr_slot_i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      scr_live[b] = beat_seen_q[b][scr_rd_addr];
    end
  end

  // A bank's event counts unless it is a scrub result of a beat never written since reset.
  assign bank_keep = scr_rsp_scrub ? scr_rsp_live : '1;

  hce_scrub_ctl #(
      .DEPTH  (DEPTH),
      .DATA_W (DESC_W),
      .RSP_LAT(2),
      .PARTS  (BEATS)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (scrub_i),
      .init_done_o  (),
      .rd_req_o     (scr_rd_req),
      .rd_addr_o    (scr_rd_addr),
      .rd_gnt_i     (scr_rd_gnt),
      .rd_live_i    (scr_live),
      .rsp_valid_i  (&bank_rd_valid),
      .rsp_data_i   (bank_rd_data),
      .rsp_corr_i   (bank_corr),
      .rsp_uncorr_i (bank_uncorr),
      .rsp_scrub_o  (scr_rsp_scrub),
      .rsp_live_o   (scr_rsp_live),
      .usr_rd_en_i  (rd_en_i),
      .usr_rd_addr_i(rd_slot_i),
      .usr_wr_en_i  (wr_valid_i),
      .usr_wr_addr_i(wr_slot_i),
      .wb_req_o     (scr_wb_req),
      .wb_addr_o    (scr_wb_addr),
      .wb_data_o    (scr_wb_data),
      .wb_gnt_i     (scr_wb_gnt),
      .fixed_o      (),
      .uncorr_o     (scrub_uncorr_o),
      .uncorr_addr_o(scr_uncorr_slot)
  );

  assign scrub_uncorr_addr_o = 16'({scr_uncorr_slot, BEAT_W'(0)});

  always_comb begin
    inj_used_d = inj_used_q;
    if (!inj_i.arm) begin
      inj_used_d = 1'b0;
    end else if (bank_inj.arm && wr_valid_i) begin
      inj_used_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_arm_q  <= 1'b0;
      inj_used_q <= 1'b0;
    end else begin
      inj_arm_q  <= inj_i.arm;
      inj_used_q <= inj_used_d;
    end
  end

  for (genvar b = 0; b < BEATS; b++) begin : gen_bank
    assign bank_wr_en[b]  = (wr_valid_i && (wr_beat_i == BEAT_W'(b))) || scr_wb_gnt;
    assign bank_corr[b]   = bank_evt[b].corr;
    assign bank_uncorr[b] = bank_evt[b].uncorr;

    hce_ecc_ram_2p #(
        .DATA_W(AXI_DATA_W),
        .DEPTH (DEPTH)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .wr_en_i    (bank_wr_en[b]),
        .wr_addr_i  (bank_wr_addr),
        .wr_data_i  (wr_valid_i ? wr_data_i : scr_wb_data[b]),
        .rd_en_i    (rd_en_i || scr_rd_gnt),
        .rd_addr_i  (bank_rd_addr),
        .rd_valid_o (bank_rd_valid[b]),
        .rd_data_o  (bank_rd_data[b]),
        .inj_i      (bank_inj),
        .inj_skip_i (1'b0),
        .inj_fired_o(bank_fired[b]),
        .evt_o      (bank_evt[b])
    );
  end

  // Banks are read in lockstep; a scrub read's result is not the launch stage's.
  assign rd_valid_o  = (&bank_rd_valid) && !scr_rsp_scrub;
  assign rd_desc_o   = hce_desc_t'(bank_rd_data);
  assign rd_uncorr_o = (|bank_uncorr) && !scr_rsp_scrub;
  assign inj_fired_o = |bank_fired;

  // Merged event: corrected or uncorrectable in any bank; the address names the lowest bank.
  always_comb begin
    evt_d        = evt_q;
    evt_d.corr   = |(bank_corr & bank_keep);
    evt_d.uncorr = |(bank_uncorr & bank_keep);
    for (int b = BEATS - 1; b >= 0; b--) begin
      if ((bank_corr[b] || bank_uncorr[b]) && bank_keep[b]) begin
        evt_d.addr = 16'({bank_evt[b].addr[SLOT_W-1:0], BEAT_W'(b)});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;

endmodule
