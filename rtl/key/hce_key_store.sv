// hce_key_store: write-only key slots of the engine (eclk), one SECDED single-port RAM.
// Function : NUM_KEYS slots of KEY_SLOT_WORDS 64-bit words at RAM address {slot, word}. Loads
//            and zeroizes from the key-load FIFO (hce_key_load), slot metadata, holders and the
//            ACQUIRE check (hce_key_slots), FETCH streams (hce_key_fetch), background scrub in
//            free RAM cycles (hce_scrub_ctl), which also zeroes the RAM after reset. Cluster
//            requests are taken round-robin, one per cycle in all; a FETCH of a cluster whose
//            previous FETCH still streams waits. RAM port priority: load writes, FETCH reads,
//            scrub write-backs, scrub reads. Injection flips bits of the next load or zeroize
//            write; scrub results of invalid slots are dropped. No port returns key bits
//            anywhere but to the lane that holds the slot. MASKED_KECCAK: each slot holds two
//            shares in two RAMs used in lockstep by loads and FETCHes, each with its own scrub
//            controller; loads are split or refreshed with bits of the store's own PRNG
//            (hce_prng, seeded from the entropy distribution); see the key page, Key shares.
// Latency  : ACQUIRE taken in t, answer in t + 1; FETCH taken in t, first beat in t + 4 at
//            the earliest, then one beat per cycle per cluster (shared RAM port). After reset no
//            request or load is taken for NUM_KEYS * KEY_SLOT_WORDS cycles (initialization).
// Handshake: load_* and req_* valid/ready (ready combinational from the arbiter); rsp_*
//            without ready, one per ACQUIRE in order; beat_* valid/ready; kills are levels.
module hce_key_store
  import hce_pkg::*;
#(
    parameter int unsigned NUM_KEYS      = 16,
    parameter int unsigned NUM_CORES     = 4,
    parameter bit          MASKED_KECCAK = 0    // MASKED_ONLY checked, two key shares
) (
    input  logic                                        clk_i,           // eclk
    input  logic                                        rst_ni,          // reset, active low
    // Key-load FIFO (sideband port and CSR key load)
    input  logic                                        load_valid_i,    // operation offered
    output logic                                        load_ready_o,    // operation taken
    input  hce_key_load_t                               load_i,          // operation
    input  logic            [    KEY_W-1:0]             load_key1_i,     // its key share 1
    // Cluster requests
    input  logic            [NUM_CORES-1:0]             req_valid_i,     // request offered
    output logic            [NUM_CORES-1:0]             req_ready_o,     // request taken
    input  hce_key_req_t    [NUM_CORES-1:0]             req_i,           // request
    output logic            [NUM_CORES-1:0]             rsp_valid_o,     // ACQUIRE answer
    output hce_key_rsp_t    [NUM_CORES-1:0]             rsp_o,           // answer
    output logic            [NUM_CORES-1:0]             beat_valid_o,    // FETCH beat offered
    input  logic            [NUM_CORES-1:0]             beat_ready_i,    // beat taken
    output hce_key_beat_t   [NUM_CORES-1:0]             beat_o,          // beat
    output logic            [NUM_CORES-1:0][WORD_W-1:0] beat_data1_o,    // its key share 1
    output logic            [NUM_CORES-1:0][ LANES-1:0] key_kill_o,      // holder of a pending slot
    // Slot state (engine registers)
    output logic            [ NUM_KEYS-1:0]             slot_valid_o,    // KEY_STATUS
    output logic            [ NUM_KEYS-1:0]             slot_pending_o,  // KEY_PENDING
    output logic                                        init_done_o,     // RAM initialized
    // RAS
    input  hce_ecc_inj_t                                inj_i,           // RAM_KEY injection
    input  logic                                        inj_share1_i,    // ... into share 1
    output logic                                        inj_fired_o,     // injection applied
    input  hce_scrub_ctrl_t                             scrub_i,         // scrub control
    output logic                                        scrub_valid_o,   // scrub: uncorr word
    output logic            [         15:0]             scrub_addr_o,    // its word address
    output hce_ecc_evt_t                                evt_o,           // ECC event
    // Share 1 (MASKED_KECCAK; zero otherwise)
    output logic                                        scrub1_valid_o,  // scrub: uncorr word
    output logic            [         15:0]             scrub1_addr_o,   // its word address
    output hce_ecc_evt_t                                evt1_o,          // ECC event
    // PRNG seed words from the entropy distribution (MASKED_KECCAK)
    input  logic                                        seed_valid_i,    // seed word offered
    output logic                                        seed_ready_o,    // seed word taken
    input  logic            [         63:0]             seed_i,          // seed word
    output logic                                        seed_req_o,      // a seed is wanted
    output logic                                        seed_rep_o       // repeated word (pulse)
);

  localparam int unsigned SlotW = $clog2(NUM_KEYS);
  localparam int unsigned RamAddrW = SlotW + 3;
  localparam int unsigned Depth = NUM_KEYS * KEY_SLOT_WORDS;
  localparam int unsigned PortW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;

  if (NUM_KEYS < 2 || NUM_KEYS > MAX_KEYS) begin : gen_err_keys
    $error("hce_key_store: NUM_KEYS must be 2..16");
  end
  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_key_store: NUM_CORES must be 1..4");
  end
  if (KEY_SLOT_WORDS != 8) begin : gen_err_slot_words
    $error("hce_key_store: a slot must be 8 words");
  end

  logic                                      sc_init_done;
  logic                                      sc0_init_done;
  // Requests
  logic         [  NUM_CORES-1:0]            req_elig;
  logic         [  NUM_CORES-1:0]            req_gnt;
  logic         [      PortW-1:0]            req_idx;
  logic                                      req_take;
  hce_key_req_t                              req_sel;
  logic                                      fetch_ok;
  logic         [KEY_BYTES_W-1:0]            fetch_len;
  // Streams
  logic         [  NUM_CORES-1:0]            fe_active;
  logic         [  NUM_CORES-1:0][SlotW-1:0] fe_slot;
  logic                                      fe_rd_req;
  logic         [   RamAddrW-1:0]            fe_rd_addr;
  logic                                      fe_rd_gnt;
  logic                                      fe_ecc_inval;
  logic         [      SlotW-1:0]            fe_ecc_slot;
  // Operations
  logic         [   NUM_KEYS-1:0]            op_pending;
  logic         [      SlotW-1:0]            op_slot;
  logic         [   NUM_KEYS-1:0]            slot_held;
  logic         [   NUM_KEYS-1:0]            slot_streamed;
  logic                                      op_wr;
  logic         [   RamAddrW-1:0]            op_wr_addr;
  logic         [     WORD_W-1:0]            op_wr_data;
  logic         [     WORD_W-1:0]            op_wr_data1;
  logic                                      rnd_ok;
  logic         [      KEY_W-1:0]            rnd;
  logic                                      rnd_take;
  logic         [     WORD_W-1:0]            ram1_rdata;
  hce_ecc_evt_t                              ram1_evt;
  logic                                      sc1_init_done;
  logic                                      inj0_fired;
  hce_ecc_inj_t                              inj0;
  logic                                      op_done;
  logic                                      op_done_zeroize;
  logic         [KEY_BYTES_W-1:0]            op_done_len;
  logic         [            7:0]            op_done_policy;
  // RAM
  logic                                      ram_req;
  logic                                      ram_we;
  logic         [   RamAddrW-1:0]            ram_addr;
  logic         [     WORD_W-1:0]            ram_wdata;
  logic                                      ram_rvalid;
  logic         [     WORD_W-1:0]            ram_rdata;
  hce_ecc_evt_t                              ram_evt;
  // Scrub
  logic                                      sc_rd_req;
  logic         [   RamAddrW-1:0]            sc_rd_addr;
  logic                                      sc_rd_gnt;
  logic                                      sc_wb_req;
  logic         [   RamAddrW-1:0]            sc_wb_addr;
  logic         [     WORD_W-1:0]            sc_wb_data;
  logic                                      sc_wb_gnt;
  logic         [   RamAddrW-1:0]            sc_uncorr_addr;
  logic                                      sc_rsp_scrub;
  logic                                      sc_rsp_live;
  logic                                      scr_skip;

  // ---------------------------------------------------------------------------------------------
  // Cluster requests: round robin, one per cycle. A FETCH waits while its cluster streams.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      req_elig[c] = req_valid_i[c] && sc_init_done &&
          !((req_i[c].op == KEY_REQ_FETCH) && fe_active[c]);
    end
  end

  hce_rr_arb #(
      .N(NUM_CORES)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_elig),
      .accept_i (1'b1),
      .gnt_o    (req_gnt),
      .gnt_idx_o(req_idx)
  );

  assign req_ready_o = req_gnt;
  assign req_take    = |req_gnt;
  assign req_sel     = req_i[req_idx];

  hce_key_slots #(
      .NUM_KEYS     (NUM_KEYS),
      .NUM_CORES    (NUM_CORES),
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_take_i  (req_take),
      .req_port_i  (req_idx),
      .req_i       (req_sel),
      .rsp_valid_o (rsp_valid_o),
      .rsp_o       (rsp_o),
      .fetch_ok_o  (fetch_ok),
      .fetch_len_o (fetch_len),
      .pending_i   (op_pending),
      .slot_held_o (slot_held),
      .op_done_i   (op_done),
      .op_slot_i   (op_slot),
      .op_zeroize_i(op_done_zeroize),
      .op_len_i    (op_done_len),
      .op_policy_i (op_done_policy),
      .ecc_inval_i (fe_ecc_inval),
      .ecc_slot_i  (fe_ecc_slot),
      .slot_valid_o(slot_valid_o),
      .key_kill_o  (key_kill_o)
  );

  // ---------------------------------------------------------------------------------------------
  // FETCH streams
  // ---------------------------------------------------------------------------------------------
  logic [KEY_BYTES_W-1:0] fetch_len_cap;

  assign fetch_len_cap = (fetch_len > KEY_BYTES_W'(KEY_W / 8)) ? KEY_BYTES_W'(KEY_W / 8) :
      fetch_len;

  hce_key_fetch #(
      .NUM_KEYS     (NUM_KEYS),
      .NUM_CORES    (NUM_CORES),
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (req_take && (req_sel.op == KEY_REQ_FETCH)),
      .start_port_i  (req_idx),
      .start_lane_i  (req_sel.lane),
      .start_slot_i  (req_sel.slot[SlotW-1:0]),
      .start_len_i   (fetch_len_cap),
      .start_blind_i (!fetch_ok),
      .start_masked_i(req_sel.masked),
      .active_o      (fe_active),
      .active_slot_o (fe_slot),
      .rd_req_o      (fe_rd_req),
      .rd_addr_o     (fe_rd_addr),
      .rd_gnt_i      (fe_rd_gnt),
      .rd_valid_i    (ram_rvalid),
      .rd_data_i     (ram_rdata),
      .rd_uncorr_i   (ram_evt.uncorr),
      .rd_data1_i    (ram1_rdata),
      .rd_uncorr1_i  (ram1_evt.uncorr),
      .ecc_inval_o   (fe_ecc_inval),
      .ecc_slot_o    (fe_ecc_slot),
      .beat_valid_o  (beat_valid_o),
      .beat_ready_i  (beat_ready_i),
      .beat_o        (beat_o),
      .beat_data1_o  (beat_data1_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Loads and zeroizes. An operation writes its slot only when no lane holds it and no stream
  // reads it, so a FETCH never returns a mix of two keys; one waiting for its slot is set aside
  // so that operations on other slots go on.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    slot_streamed = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (fe_active[c]) begin
        slot_streamed[fe_slot[c]] = 1'b1;
      end
    end
  end

  hce_key_load #(
      .NUM_KEYS     (NUM_KEYS),
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .en_i          (sc_init_done),
      .load_valid_i  (load_valid_i),
      .load_ready_o  (load_ready_o),
      .load_i        (load_i),
      .load_key1_i   (load_key1_i),
      .rnd_ok_i      (rnd_ok),
      .rnd_i         (rnd),
      .rnd_take_o    (rnd_take),
      .pending_o     (op_pending),
      .busy_i        (slot_held | slot_streamed),
      .wr_en_o       (op_wr),
      .wr_addr_o     (op_wr_addr),
      .wr_data_o     (op_wr_data),
      .wr_data1_o    (op_wr_data1),
      .done_o        (op_done),
      .done_slot_o   (op_slot),
      .done_zeroize_o(op_done_zeroize),
      .done_len_o    (op_done_len),
      .done_policy_o (op_done_policy)
  );

  assign slot_pending_o = op_pending;

  // ---------------------------------------------------------------------------------------------
  // RAM port: load writes, then FETCH reads, then scrub write-backs, then scrub reads. The
  // initialization writes come through the write-back slot while no other user is allowed.
  // ---------------------------------------------------------------------------------------------
  assign fe_rd_gnt = fe_rd_req && !op_wr;
  assign sc_wb_gnt = sc_wb_req && !op_wr && !fe_rd_req;
  assign sc_rd_gnt = sc_rd_req && !op_wr && !fe_rd_req && !sc_wb_req;

  assign ram_req   = op_wr || fe_rd_req || sc_wb_req || sc_rd_req;
  assign ram_we    = op_wr || (!fe_rd_req && sc_wb_req);
  always_comb begin
    if (op_wr) begin
      ram_addr = op_wr_addr;
    end else if (fe_rd_req) begin
      ram_addr = fe_rd_addr;
    end else if (sc_wb_req) begin
      ram_addr = sc_wb_addr;
    end else begin
      ram_addr = sc_rd_addr;
    end
  end
  assign ram_wdata = op_wr ? op_wr_data : sc_wb_data;

  // Injection targets the next load or zeroize write; a scrub write-back or initialization
  // write never takes it (the wrapper's inj_skip_i); one flip per arm (the wrapper's one-shot).

  hce_ecc_ram_1p #(
      .DATA_W(WORD_W),
      .DEPTH (Depth)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ram_req),
      .we_i       (ram_we),
      .addr_i     (ram_addr),
      .wdata_i    (ram_wdata),
      .rvalid_o   (ram_rvalid),
      .rdata_o    (ram_rdata),
      .inj_i      (inj0),
      .inj_skip_i (!op_wr),
      .inj_fired_o(inj0_fired),
      .evt_o      (ram_evt)
  );

  hce_scrub_ctl #(
      .DEPTH  (Depth),
      .DATA_W (WORD_W),
      .RSP_LAT(2),
      .INIT   (1'b1)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (scrub_i),
      .init_done_o  (sc0_init_done),
      .rd_req_o     (sc_rd_req),
      .rd_addr_o    (sc_rd_addr),
      .rd_gnt_i     (sc_rd_gnt),
      .rd_live_i    (slot_valid_o[sc_rd_addr[RamAddrW-1:3]]),
      .rsp_valid_i  (ram_rvalid),
      .rsp_data_i   (ram_rdata),
      .rsp_corr_i   (ram_evt.corr),
      .rsp_uncorr_i (ram_evt.uncorr),
      .rsp_scrub_o  (sc_rsp_scrub),
      .rsp_live_o   (sc_rsp_live),
      .usr_rd_en_i  (fe_rd_gnt),
      .usr_rd_addr_i(fe_rd_addr),
      .usr_wr_en_i  (op_wr),
      .usr_wr_addr_i(op_wr_addr),
      .wb_req_o     (sc_wb_req),
      .wb_addr_o    (sc_wb_addr),
      .wb_data_o    (sc_wb_data),
      .wb_gnt_i     (sc_wb_gnt),
      .fixed_o      (),
      .uncorr_o     (scrub_valid_o),
      .uncorr_addr_o(sc_uncorr_addr)
  );

  assign scrub_addr_o = 16'(sc_uncorr_addr);

  // A scrub read of a slot that holds no key (its valid bit at the grant, carried with the read
  // by the scrub controller) is dropped: no write-back, no event, no report; its words are
  // rewritten before any FETCH can read them.
  assign scr_skip = sc_rsp_scrub && !sc_rsp_live;
  assign evt_o    = scr_skip ? '0 : ram_evt;
  assign init_done_o = sc_init_done;
  assign sc_init_done = sc0_init_done && sc1_init_done;

  // ---------------------------------------------------------------------------------------------
  // Share 1 (MASKED_KECCAK): its RAM takes the load writes and FETCH reads in the cycles share
  // 0's RAM does (same address), and its own scrub controller's write-backs and reads in the
  // other cycles; the store's PRNG gives the 512-bit share-split value of each load.
  // ---------------------------------------------------------------------------------------------
  if (MASKED_KECCAK) begin : gen_share1
    logic                        ram1_req;
    logic                        ram1_we;
    logic         [RamAddrW-1:0] ram1_addr;
    logic         [  WORD_W-1:0] ram1_wdata;
    logic                        ram1_rvalid;
    hce_ecc_evt_t                ram1_evt_raw;
    hce_ecc_inj_t                inj1;
    logic                        inj1_fired;
    logic                        sc1_rd_req;
    logic         [RamAddrW-1:0] sc1_rd_addr;
    logic                        sc1_rd_gnt;
    logic                        sc1_wb_req;
    logic         [RamAddrW-1:0] sc1_wb_addr;
    logic         [  WORD_W-1:0] sc1_wb_data;
    logic                        sc1_wb_gnt;
    logic         [RamAddrW-1:0] sc1_uncorr_addr;
    logic                        sc1_uncorr;
    logic                        sc1_rsp_scrub;
    logic                        sc1_rsp_live;
    logic                        prng_start_ok;  // no reseed is ever due: the same as rnd_ok
    logic                        unused_prng;

    assign unused_prng = prng_start_ok;

    assign sc1_wb_gnt = sc1_wb_req && !op_wr && !fe_rd_req;
    assign sc1_rd_gnt = sc1_rd_req && !op_wr && !fe_rd_req && !sc1_wb_req;
    assign ram1_req   = op_wr || fe_rd_req || sc1_wb_req || sc1_rd_req;
    assign ram1_we    = op_wr || (!fe_rd_req && sc1_wb_req);
    always_comb begin
      if (op_wr) begin
        ram1_addr = op_wr_addr;
      end else if (fe_rd_req) begin
        ram1_addr = fe_rd_addr;
      end else if (sc1_wb_req) begin
        ram1_addr = sc1_wb_addr;
      end else begin
        ram1_addr = sc1_rd_addr;
      end
    end
    assign ram1_wdata = op_wr ? op_wr_data1 : sc1_wb_data;

    // SHARE1 sends the RAM_KEY injection to this RAM, else to share 0's.
    always_comb begin
      inj0     = inj_i;
      inj1     = inj_i;
      inj0.arm = inj_i.arm && !inj_share1_i;
      inj1.arm = inj_i.arm && inj_share1_i;
    end

    hce_ecc_ram_1p #(
        .DATA_W(WORD_W),
        .DEPTH (Depth)
    ) u_ram1 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (ram1_req),
        .we_i       (ram1_we),
        .addr_i     (ram1_addr),
        .wdata_i    (ram1_wdata),
        .rvalid_o   (ram1_rvalid),
        .rdata_o    (ram1_rdata),
        .inj_i      (inj1),
        .inj_skip_i (!op_wr),
        .inj_fired_o(inj1_fired),
        .evt_o      (ram1_evt_raw)
    );

    hce_scrub_ctl #(
        .DEPTH  (Depth),
        .DATA_W (WORD_W),
        .RSP_LAT(2),
        .INIT   (1'b1)
    ) u_scrub1 (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctrl_i       (scrub_i),
        .init_done_o  (sc1_init_done),
        .rd_req_o     (sc1_rd_req),
        .rd_addr_o    (sc1_rd_addr),
        .rd_gnt_i     (sc1_rd_gnt),
        .rd_live_i    (slot_valid_o[sc1_rd_addr[RamAddrW-1:3]]),
        .rsp_valid_i  (ram1_rvalid),
        .rsp_data_i   (ram1_rdata),
        .rsp_corr_i   (ram1_evt_raw.corr),
        .rsp_uncorr_i (ram1_evt_raw.uncorr),
        .rsp_scrub_o  (sc1_rsp_scrub),
        .rsp_live_o   (sc1_rsp_live),
        .usr_rd_en_i  (fe_rd_gnt),
        .usr_rd_addr_i(fe_rd_addr),
        .usr_wr_en_i  (op_wr),
        .usr_wr_addr_i(op_wr_addr),
        .wb_req_o     (sc1_wb_req),
        .wb_addr_o    (sc1_wb_addr),
        .wb_data_o    (sc1_wb_data),
        .wb_gnt_i     (sc1_wb_gnt),
        .fixed_o      (),
        .uncorr_o     (sc1_uncorr),
        .uncorr_addr_o(sc1_uncorr_addr)
    );

    // Share 1's words are reported after share 0's: address NUM_KEYS * 8 + {slot, word}.
    always_comb begin
      ram1_evt      = ram1_evt_raw;
      ram1_evt.addr = 16'(ram1_evt_raw.addr) + 16'(Depth);
    end
    assign evt1_o         = (sc1_rsp_scrub && !sc1_rsp_live) ? '0 : ram1_evt;
    assign scrub1_valid_o = sc1_uncorr;
    assign scrub1_addr_o  = 16'(sc1_uncorr_addr) + 16'(Depth);
    assign inj_fired_o    = inj0_fired || inj1_fired;

    hce_prng #(
        .INST (4),
        .OUT_W(KEY_W)
    ) u_prng (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .seed_valid_i  (seed_valid_i),
        .seed_ready_o  (seed_ready_o),
        .seed_i        (seed_i),
        .seed_req_o    (seed_req_o),
        .seed_rep_o    (seed_rep_o),
        .reseed_perms_i(16'd0),
        .perm_start_i  (1'b0),
        .busy_i        (1'b0),
        .rnd_ready_o   (rnd_ok),
        .start_ok_o    (prng_start_ok),
        .rnd_take_i    (rnd_take),
        .rnd_o         (rnd)
    );
  end else begin : gen_no_share1
    logic unused_share1;

    assign unused_share1  = ^{load_key1_i, inj_share1_i, seed_valid_i, seed_i, op_wr_data1,
                              rnd_take, ram1_evt};
    assign inj0 = inj_i;
    assign inj_fired_o = inj0_fired;
    assign sc1_init_done = 1'b1;
    assign ram1_rdata = '0;
    assign ram1_evt = '0;
    assign evt1_o = '0;
    assign scrub1_valid_o = 1'b0;
    assign scrub1_addr_o = '0;
    assign rnd_ok = 1'b1;
    assign rnd = '0;
    assign seed_ready_o = 1'b0;
    assign seed_req_o = 1'b0;
    assign seed_rep_o = 1'b0;
  end

endmodule
