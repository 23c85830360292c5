// hce_ent_dist: PRNG seed distribution of the masked Keccak option (eclk).
// Function : delivers the 64-bit entropy words from the entropy crossing to the cores' PRNGs,
//            one core at a time: a core that asks for a seed (seed_req_i) and can take a word
//            (seed_ready_i) is granted round robin, and keeps the grant while it asks, so the
//            2 x 13 words of one seed go to one core in order. Per core it keeps a seeded flag
//            (set when a core's first seed is complete). It counts, per cycle, the cores whose
//            masked round or start waits for the PRNG and the repeated seed words, for the
//            engine registers, and raises the ERR_CAUSE_ENTROPY event (a repeated seed word or
//            an entropy time-out) as pulses spaced far enough apart to cross to aclk through
//            hce_pulse_sync (events in between merge into the next pulse).
// Latency  : a word reaches the granted core in the cycle it is at the crossing's head; the
//            grant is a flop (one cycle from the request to the first word).
// Handshake: valid/ready from the crossing; per core seed valid/ready.
module hce_ent_dist #(
    parameter  int unsigned NUM_CORES = 4,
    localparam int unsigned IdxW      = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1,
    localparam int unsigned CntW      = $clog2(NUM_CORES + 1)
) (
    input  logic                 clk_i,         // eclk
    input  logic                 rst_ni,        // eclk reset, active low
    // Entropy words from the crossing
    input  logic                 ent_valid_i,   // word at the head
    output logic                 ent_ready_o,   // word taken
    input  logic [         63:0] ent_data_i,    // word
    // Cores' PRNG seed ports
    input  logic [NUM_CORES-1:0] seed_req_i,    // a seed is wanted
    input  logic [NUM_CORES-1:0] seed_ready_i,  // a word can be taken
    output logic [NUM_CORES-1:0] seed_valid_o,  // word offered to the core
    output logic [         63:0] seed_o,        // word (every core)
    input  logic [NUM_CORES-1:0] seed_rep_i,    // repeated word (pulse)
    input  logic [NUM_CORES-1:0] rnd_wait_i,    // masked work waits (per cycle)
    input  logic [NUM_CORES-1:0] ent_tmo_i,     // entropy time-out (pulse)
    // Status and counts for the engine registers
    output logic [NUM_CORES-1:0] seeded_o,      // a first seed was loaded
    output logic [NUM_CORES-1:0] granted_o,     // the core takes a seed now
    output logic [     CntW-1:0] wait_cnt_o,    // cores waiting this cycle
    output logic [     CntW-1:0] rep_cnt_o,     // repeated words this cycle
    // ERR_CAUSE_ENTROPY event towards aclk (pulses at least EvtGap cycles apart)
    output logic                 evt_pulse_o
);

  // hce_pulse_sync needs two pulses at least 2 aclk + 2 eclk periods apart; aclk is the faster
  // clock in every configuration, so 8 eclk cycles are enough.
  localparam int unsigned EvtGap = 8;

  logic                 gnt_valid_q;
  logic [     IdxW-1:0] gnt_q;
  logic [NUM_CORES-1:0] arb_req;
  logic [NUM_CORES-1:0] arb_gnt;
  logic [     IdxW-1:0] arb_idx;
  logic                 arb_take;
  logic                 gnt_done;
  logic [NUM_CORES-1:0] seeded_q;
  logic [NUM_CORES-1:0] req_q;

  // A new grant only while no core holds one; the holder keeps it until its request falls.
  assign arb_req  = gnt_valid_q ? '0 : (seed_req_i & seed_ready_i);
  assign arb_take = |arb_gnt;
  assign gnt_done = gnt_valid_q && !seed_req_i[gnt_q];

  hce_rr_arb #(
      .N(NUM_CORES)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .accept_i (arb_take),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_valid_q <= 1'b0;
      gnt_q       <= '0;
    end else if (gnt_done) begin
      gnt_valid_q <= 1'b0;
    end else if (arb_take) begin
      gnt_valid_q <= 1'b1;
      gnt_q       <= arb_idx;
    end
  end

  always_comb begin
    seed_valid_o = '0;
    granted_o    = '0;
    if (gnt_valid_q) begin
      seed_valid_o[gnt_q] = ent_valid_i && seed_req_i[gnt_q];
      granted_o[gnt_q]    = 1'b1;
    end
  end

  assign seed_o      = ent_data_i;
  assign ent_ready_o = gnt_valid_q && seed_req_i[gnt_q] && seed_ready_i[gnt_q];

  // Seeded: the core's request fell after it had been high (its first seed is in).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q    <= '0;
      seeded_q <= '0;
    end else begin
      req_q    <= seed_req_i;
      seeded_q <= seeded_q | (req_q & ~seed_req_i);
    end
  end

  assign seeded_o = seeded_q;

  always_comb begin
    wait_cnt_o = '0;
    rep_cnt_o  = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      wait_cnt_o = wait_cnt_o + CntW'(rnd_wait_i[c]);
      rep_cnt_o  = rep_cnt_o + CntW'(seed_rep_i[c]);
    end
  end

  // ERR_CAUSE_ENTROPY: pending until the next pulse slot.
  localparam int unsigned GapW = $clog2(EvtGap);

  logic            evt_pend_q;
  logic [GapW-1:0] gap_q;
  logic            evt_any;
  logic            evt_fire;

  assign evt_any  = (|seed_rep_i) || (|ent_tmo_i);
  assign evt_fire = (evt_pend_q || evt_any) && (gap_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_pend_q <= 1'b0;
      gap_q      <= '0;
    end else begin
      if (evt_fire) begin
        evt_pend_q <= 1'b0;
        gap_q      <= GapW'(EvtGap - 1);
      end else begin
        if (evt_any) begin
          evt_pend_q <= 1'b1;
        end
        if (gap_q != '0) begin
          gap_q <= gap_q - GapW'(1);
        end
      end
    end
  end

  assign evt_pulse_o = evt_fire;

endmodule
