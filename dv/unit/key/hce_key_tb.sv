// hce_key_tb: cocotb harness of the key store.
// Function : instantiates hce_key_store with the same ports as plain vectors and holds it in
//            reset until the testbench has driven rst_ni low once.
// Latency  : none added.
// Handshake: those of hce_key_store.
module hce_key_tb
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_KEYS      = 16,
    parameter  int unsigned NUM_CORES     = 4,
    parameter  bit          MASKED_KECCAK = 0,
    localparam int unsigned LoadW         = $bits(hce_key_load_t),
    localparam int unsigned ReqW          = $bits(hce_key_req_t),
    localparam int unsigned RspW          = $bits(hce_key_rsp_t),
    localparam int unsigned BeatW         = $bits(hce_key_beat_t)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               load_valid_i,
    output logic                               load_ready_o,
    input  logic [                  LoadW-1:0] load_i,
    input  logic [                  KEY_W-1:0] load_key1_i,
    input  logic [              NUM_CORES-1:0] req_valid_i,
    output logic [              NUM_CORES-1:0] req_ready_o,
    input  logic [         NUM_CORES*ReqW-1:0] req_i,
    output logic [              NUM_CORES-1:0] rsp_valid_o,
    output logic [         NUM_CORES*RspW-1:0] rsp_o,
    output logic [              NUM_CORES-1:0] beat_valid_o,
    input  logic [              NUM_CORES-1:0] beat_ready_i,
    output logic [        NUM_CORES*BeatW-1:0] beat_o,
    output logic [       NUM_CORES*WORD_W-1:0] beat_data1_o,
    output logic [        NUM_CORES*LANES-1:0] key_kill_o,
    output logic [               NUM_KEYS-1:0] slot_valid_o,
    output logic [               NUM_KEYS-1:0] slot_pending_o,
    output logic                               init_done_o,
    input  logic [   $bits(hce_ecc_inj_t)-1:0] inj_i,
    input  logic                               inj_share1_i,
    output logic                               inj_fired_o,
    input  logic [$bits(hce_scrub_ctrl_t)-1:0] scrub_i,
    output logic                               scrub_valid_o,
    output logic [                       15:0] scrub_addr_o,
    output logic [   $bits(hce_ecc_evt_t)-1:0] evt_o,
    output logic                               scrub1_valid_o,
    output logic [                       15:0] scrub1_addr_o,
    output logic [   $bits(hce_ecc_evt_t)-1:0] evt1_o,
    input  logic                               seed_valid_i,
    output logic                               seed_ready_o,
    input  logic [                       63:0] seed_i,
    output logic                               seed_req_o,
    output logic                               seed_rep_o
);

  // Time-zero guard: with random initial values the simulator may see a clock edge with rst_ni
  // high before the testbench drives it; the store stays in reset until rst_ni was seen low.
  logic tb_rst_seen;
  logic dut_rst_n;
  initial tb_rst_seen = 1'b0;
  // A set-only flag of the testbench, not design logic.
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) tb_rst_seen = 1'b1;
  // verilator lint_on LATCH
  assign dut_rst_n = rst_ni & tb_rst_seen;

  hce_key_store #(
      .NUM_KEYS     (NUM_KEYS),
      .NUM_CORES    (NUM_CORES),
      .MASKED_KECCAK(MASKED_KECCAK)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (dut_rst_n),
      .load_valid_i  (load_valid_i),
      .load_ready_o  (load_ready_o),
      .load_i        (hce_key_load_t'(load_i)),
      .load_key1_i   (load_key1_i),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready_o),
      .req_i         (req_i),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .beat_valid_o  (beat_valid_o),
      .beat_ready_i  (beat_ready_i),
      .beat_o        (beat_o),
      .beat_data1_o  (beat_data1_o),
      .key_kill_o    (key_kill_o),
      .slot_valid_o  (slot_valid_o),
      .slot_pending_o(slot_pending_o),
      .init_done_o   (init_done_o),
      .inj_i         (hce_ecc_inj_t'(inj_i)),
      .inj_share1_i  (inj_share1_i),
      .inj_fired_o   (inj_fired_o),
      .scrub_i       (hce_scrub_ctrl_t'(scrub_i)),
      .scrub_valid_o (scrub_valid_o),
      .scrub_addr_o  (scrub_addr_o),
      .evt_o         (evt_o),
      .scrub1_valid_o(scrub1_valid_o),
      .scrub1_addr_o (scrub1_addr_o),
      .evt1_o        (evt1_o),
      .seed_valid_i  (seed_valid_i),
      .seed_ready_o  (seed_ready_o),
      .seed_i        (seed_i),
      .seed_req_o    (seed_req_o),
      .seed_rep_o    (seed_rep_o)
  );

endmodule
