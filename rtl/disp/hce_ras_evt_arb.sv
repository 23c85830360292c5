// hce_ras_evt_arb: engine-domain RAS event collector (eclk).
// Function : the clusters report state-bank parity events as one-cycle pulses (corr or uncorr
//            set) without a ready. Each core's event is held in a register and sent, round
//            robin among the cores, as an hce_ras_evt_t into the RAS event FIFO. An event that
//            arrives while its core's register is still full is merged into it (flags ORed,
//            the first address kept), so no kind of event is lost; the count of events merged
//            this way is lower than the number of pulses.
// A stalled offer keeps its grant, so the event offered to the skid buffer stays stable.
// Latency  : two cycles from the pulse to the FIFO input (hold register, skid buffer).
// Handshake: par_evt_i is a pulse per core; out_* is valid/ready.
module hce_ras_evt_arb
  import hce_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // State-bank parity events of the clusters
    input  hce_ecc_evt_t [NUM_CORES-1:0] par_evt_i,
    // To the RAS event FIFO
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output hce_ras_evt_t                 out_o
);

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : gen_err_cores
    $error("hce_ras_evt_arb: NUM_CORES must be 1..4");
  end

  localparam int unsigned EvtW = $bits(hce_ras_evt_t);

  logic         [NUM_CORES-1:0] hold_valid_q;
  hce_ecc_evt_t [NUM_CORES-1:0] hold_evt_q;
  logic         [NUM_CORES-1:0] hold_take;
  logic         [NUM_CORES-1:0] evt_in;
  logic                         mux_valid;
  hce_ras_evt_t                 mux_evt;
  logic                         skid_ready;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      evt_in[c] = par_evt_i[c].corr || par_evt_i[c].uncorr;
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_hold
    logic merge;
    assign merge = hold_valid_q[c] && !hold_take[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[c] <= 1'b0;
      end else if (evt_in[c] || hold_take[c]) begin
        hold_valid_q[c] <= evt_in[c] || merge;
      end
    end

    always_ff @(posedge clk_i) begin
      if (evt_in[c]) begin
        if (merge) begin
          hold_evt_q[c].corr   <= hold_evt_q[c].corr || par_evt_i[c].corr;
          hold_evt_q[c].uncorr <= hold_evt_q[c].uncorr || par_evt_i[c].uncorr;
        end else begin
          hold_evt_q[c] <= par_evt_i[c];
        end
      end
    end
  end

  if (NUM_CORES == 1) begin : gen_single
    assign mux_valid    = hold_valid_q[0];
    assign hold_take[0] = hold_valid_q[0] && skid_ready;
    always_comb begin
      mux_evt     = '0;
      mux_evt.ram = RAM_STATE_BANK;
      mux_evt.evt = hold_evt_q[0];
    end
  end else begin : gen_rr
    localparam int unsigned IdxW = $clog2(NUM_CORES);
    logic [NUM_CORES-1:0] arb_gnt;
    logic [     IdxW-1:0] arb_idx;
    logic [NUM_CORES-1:0] gnt;
    logic [     IdxW-1:0] gnt_idx;
    logic                 hold_q;
    logic [     IdxW-1:0] hold_idx_q;

    hce_rr_arb #(
        .N(NUM_CORES)
    ) u_rr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (hold_valid_q),
        .accept_i (mux_valid && skid_ready),
        .gnt_o    (arb_gnt),
        .gnt_idx_o(arb_idx)
    );

    always_comb begin
      gnt     = arb_gnt;
      gnt_idx = arb_idx;
      if (hold_q) begin
        gnt             = '0;
        gnt[hold_idx_q] = 1'b1;
        gnt_idx         = hold_idx_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q     <= 1'b0;
        hold_idx_q <= '0;
      end else begin
        hold_q     <= mux_valid && !skid_ready;
        hold_idx_q <= gnt_idx;
      end
    end

    assign mux_valid = |gnt;
    assign hold_take = gnt & {NUM_CORES{skid_ready}};
    always_comb begin
      mux_evt      = '0;
      mux_evt.ram  = RAM_STATE_BANK;
      mux_evt.core = CORE_ID_W'(gnt_idx);
      mux_evt.evt  = hold_evt_q[gnt_idx];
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
