// hce_ras_evt_arb: engine-domain RAS event collector (eclk).
// Function : the clusters report state-bank parity events as one-cycle pulses (corr and/or
//            uncorr set) without a ready. Per core, an offer register holds the event offered to
//            the round-robin arbiter and does not change until it is taken. An event that finds
//            the offer register full and not being taken is counted in the core's pending
//            counters (corrected, uncorrectable; PEND_CNT_W bits each, with the lane address of
//            the latest such event). A free offer register loads from the pending counters first
//            (corr and uncorr set where the count is non-zero, each of those decremented), else the
//            new pulse, so the RAS counters receive every event; only the lane addresses of
//            pending events are reduced to the latest one. A count at its maximum stays there and
//            the event is reported on drop_o instead (counted by the engine registers).
// A stalled offer keeps its grant, so the event at the skid buffer input stays stable.
// Latency  : two cycles from a pulse to the FIFO input when its core has nothing pending
//            (offer register, skid buffer).
// Handshake: par_evt_i is a pulse per core; out_* is valid/ready; drop_o is a pulse per core.
module hce_ras_evt_arb
  import hce_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 4,
    parameter int unsigned PEND_CNT_W = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // State-bank parity events of the clusters
    input  hce_ecc_evt_t [NUM_CORES-1:0] par_evt_i,
    // To the RAS event FIFO
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output hce_ras_evt_t                 out_o,
    // Events lost at a full pending count
    output logic         [NUM_CORES-1:0] drop_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_ras_evt_arb: NUM_CORES must be 1..4");
  end
  if (PEND_CNT_W < 2 || PEND_CNT_W > 8) begin : gen_err_pend_cnt_w
    $error("hce_ras_evt_arb: PEND_CNT_W must be 2..8");
  end

  localparam int unsigned EvtW = $bits(hce_ras_evt_t);
  localparam logic [PEND_CNT_W-1:0] PendMax = '1;

  // Pending count after one cycle: a decrement and an increment in the same cycle cancel; a
  // count at PendMax stays there (the event is reported on drop_o).
  function automatic logic [PEND_CNT_W-1:0] pend_next(logic [PEND_CNT_W-1:0] cnt, logic inc,
                                                      logic dec);
    logic [PEND_CNT_W-1:0] next;
    next = cnt;
    if (dec && !inc) begin
      next = cnt - 1'b1;
    end else if (inc && !dec && (cnt != PendMax)) begin
      next = cnt + 1'b1;
    end
    return next;
  endfunction

  logic         [NUM_CORES-1:0] off_valid_q;  // offer register full
  hce_ecc_evt_t [NUM_CORES-1:0] off_evt_q;
  logic         [NUM_CORES-1:0] off_take;  // the offer is taken by the skid buffer now
  logic                         mux_valid;
  hce_ras_evt_t                 mux_evt;
  logic                         skid_ready;

  // ---------------------------------------------------------------------------------------------
  // Per core: offer register and pending counters
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    logic                          evt_in;
    logic                          pend_any;
    logic                          off_free;
    logic                          load_pend;  // offer register loads from the pending counters
    logic                          load_in;  // offer register loads the new pulse
    logic                          to_pend;  // the new pulse goes to the pending counters
    logic         [PEND_CNT_W-1:0] pend_corr_q;
    logic         [PEND_CNT_W-1:0] pend_uncorr_q;
    logic         [          15:0] pend_addr_q;
    hce_ecc_evt_t                  pend_evt;
    logic                          corr_inc;
    logic                          corr_dec;
    logic                          uncorr_inc;
    logic                          uncorr_dec;

    assign evt_in = par_evt_i[c].corr || par_evt_i[c].uncorr;
    assign pend_any = (pend_corr_q != '0) || (pend_uncorr_q != '0);
    assign off_free = !off_valid_q[c] || off_take[c];
    assign load_pend = off_free && pend_any;
    assign load_in = off_free && !pend_any && evt_in;
    assign to_pend = evt_in && !load_in;

    assign corr_inc = to_pend && par_evt_i[c].corr;
    assign corr_dec = load_pend && pend_evt.corr;
    assign uncorr_inc = to_pend && par_evt_i[c].uncorr;
    assign uncorr_dec = load_pend && pend_evt.uncorr;
    assign drop_o[c]  = (corr_inc && !corr_dec && (pend_corr_q == PendMax)) ||
        (uncorr_inc && !uncorr_dec && (pend_uncorr_q == PendMax));

    always_comb begin
      pend_evt        = '0;
      pend_evt.corr   = (pend_corr_q != '0);
      pend_evt.uncorr = (pend_uncorr_q != '0);
      pend_evt.addr   = pend_addr_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        off_valid_q[c] <= 1'b0;
      end else if (off_free) begin
        off_valid_q[c] <= load_pend || load_in;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_pend) begin
        off_evt_q[c] <= pend_evt;
      end else if (load_in) begin
        off_evt_q[c] <= par_evt_i[c];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_corr_q   <= '0;
        pend_uncorr_q <= '0;
      end else begin
        pend_corr_q   <= pend_next(pend_corr_q, corr_inc, corr_dec);
        pend_uncorr_q <= pend_next(pend_uncorr_q, uncorr_inc, uncorr_dec);
      end
    end

    always_ff @(posedge clk_i) begin
      if (to_pend) begin
        pend_addr_q <= par_evt_i[c].addr;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Round robin among the offer registers
  // ---------------------------------------------------------------------------------------------
  if (NUM_CORES == 1) begin : gen_single
    assign mux_valid   = off_valid_q[0];
    assign off_take[0] = off_valid_q[0] && skid_ready;
    always_comb begin
      mux_evt     = '0;
      mux_evt.ram = RAM_STATE_BANK;
      mux_evt.evt = off_evt_q[0];
    end
  end else begin : gen_rr
    localparam int unsigned IdxW = $clog2(NUM_CORES);
    logic [NUM_CORES-1:0] rr_req;
    logic [NUM_CORES-1:0] arb_gnt;
    logic [     IdxW-1:0] arb_idx;
    logic [NUM_CORES-1:0] hold_gnt_q;  // grant of a stalled offer, else zero

    // While an offer is stalled only its core requests, so the arbiter's own grant is the held
    // one and its priority moves past that core when the offer is taken.
    assign rr_req = (|hold_gnt_q) ? (off_valid_q & hold_gnt_q) : off_valid_q;

    hce_rr_arb #(
        .N(NUM_CORES)
    ) u_rr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (rr_req),
        .accept_i (mux_valid && skid_ready),
        .gnt_o    (arb_gnt),
        .gnt_idx_o(arb_idx)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_gnt_q <= '0;
      end else begin
        hold_gnt_q <= (mux_valid && !skid_ready) ? arb_gnt : '0;
      end
    end

    assign mux_valid = |arb_gnt;
    assign off_take  = arb_gnt & {NUM_CORES{skid_ready}};
    always_comb begin
      mux_evt      = '0;
      mux_evt.ram  = RAM_STATE_BANK;
      mux_evt.core = CORE_ID_W'(arb_idx);
      mux_evt.evt  = off_evt_q[arb_idx];
    end
  end

  logic [EvtW-1:0] out_bits;

  hce_skid_buf #(
      .WIDTH(EvtW)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mux_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (mux_evt),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_bits)
  );

  assign out_o = hce_ras_evt_t'(out_bits);

endmodule
