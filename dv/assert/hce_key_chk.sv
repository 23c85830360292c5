// hce_key_chk: checker of the key store and of its requesters (concurrent SVA).
// Function : the load port and every cluster request port hold a stalled offer with a stable
//            word; request ops are ACQUIRE, FETCH or RELEASE; exactly one answer per ACQUIRE,
//            one cycle after it was taken; beat ports hold a stalled beat; request grants are
//            one-hot or zero; a slot is written only while pending and not held; at most one
//            RAM user per cycle; nothing is taken before the RAM is initialized; a kill only
//            while a slot is pending. Cover points of the test plan (UC3_KEY_STORE_UNIT,
//            UC3_KEY_NONBLOCK, UC3_KEY_HYGIENE): answers, beats, releases, kills, operations
//            waiting for holders and written beside them, scrub write-backs, loads of a pending
//            slot and zeroizes of a held one.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_key_chk
  import hce_pkg::*;
#(
    parameter  int unsigned NUM_KEYS  = 16,
    parameter  int unsigned NUM_CORES = 4,
    localparam int unsigned LoadW     = $bits(hce_key_load_t),
    localparam int unsigned ReqW      = $bits(hce_key_req_t),
    localparam int unsigned BeatW     = $bits(hce_key_beat_t),
    localparam int unsigned SlotW     = $clog2(NUM_KEYS)
) (
    input logic                                     clk_i,           // eclk
    input logic                                     rst_ni,          // reset, active low
    input logic                                     load_valid_i,    // load offered
    input logic                                     load_ready_i,    // load taken
    input hce_key_load_t                            load_i,          // load word
    input logic          [NUM_CORES-1:0]            req_valid_i,     // request offered
    input logic          [NUM_CORES-1:0]            req_ready_i,     // request taken
    input hce_key_req_t  [NUM_CORES-1:0]            req_i,           // request word
    input logic          [NUM_CORES-1:0]            rsp_valid_i,     // ACQUIRE answer
    input logic          [NUM_CORES-1:0]            beat_valid_i,    // beat offered
    input logic          [NUM_CORES-1:0]            beat_ready_i,    // beat taken
    input hce_key_beat_t [NUM_CORES-1:0]            beat_i,          // beat word
    input logic          [NUM_CORES-1:0][LANES-1:0] key_kill_i,      // kills
    input logic          [ NUM_KEYS-1:0]            slot_pending_i,  // pending slots
    input logic                                     init_done_i,     // RAM initialized
    input logic                                     op_wr_i,         // load/zeroize write
    input logic          [    SlotW-1:0]            op_wr_slot_i,    // its slot
    input logic          [ NUM_KEYS-1:0]            slot_held_i,     // slot held
    input logic          [          3:0]            ram_users_i      // op write, FETCH read,
                                                                     // scrub write-back, read
);

  hce_hs_chk #(
      .WIDTH(LoadW)
  ) u_load_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(load_valid_i),
      .ready_i(load_ready_i),
      .data_i (load_i)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_port
    logic acq_q;

    hce_hs_chk #(
        .WIDTH(ReqW)
    ) u_req_hs_chk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(req_valid_i[c]),
        .ready_i(req_ready_i[c]),
        .data_i (req_i[c])
    );

    hce_hs_chk #(
        .WIDTH(BeatW)
    ) u_beat_hs_chk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(beat_valid_i[c]),
        .ready_i(beat_ready_i[c]),
        .data_i (beat_i[c])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acq_q <= 1'b0;
      end else begin
        acq_q <= req_valid_i[c] && req_ready_i[c] && (req_i[c].op == KEY_REQ_ACQUIRE);
      end
    end

    a_op_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] |-> req_i[c].op inside {KEY_REQ_ACQUIRE, KEY_REQ_FETCH, KEY_REQ_RELEASE})
    else $error("hce_key_chk: port %0d offers an undefined op", c);

    a_rsp_per_acquire :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i[c] == acq_q)
    else $error("hce_key_chk: port %0d answer not one cycle after its ACQUIRE", c);

    a_ready_with_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_ready_i[c] |-> req_valid_i[c])
    else $error("hce_key_chk: port %0d ready without a request", c);
  end

  a_req_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_i))
  else $error("hce_key_chk: two requests taken in one cycle");

  // A load or zeroize writes a slot only while it is pending and has no holder (a FETCH of a
  // lane that is no holder may start meanwhile: it streams zeros).
  a_write_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_wr_i |-> slot_pending_i[op_wr_slot_i] && !slot_held_i[op_wr_slot_i])
  else $error("hce_key_chk: slot written while pending is low or while a lane holds it");

  a_ram_users_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ram_users_i))
  else $error("hce_key_chk: two RAM users in one cycle");

  a_no_take_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_i |-> (req_ready_i == '0) && !load_ready_i)
  else $error("hce_key_chk: request or load taken before the RAM is initialized");

  a_kill_needs_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (key_kill_i != '0) |-> (slot_pending_i != '0))
  else $error("hce_key_chk: kill without a pending slot");

  // Cover points (make coverage, --coverage-user).
  logic                cov_release;
  logic                cov_beat;
  logic [NUM_KEYS-1:0] cov_waiting;  // pending slots that a lane still holds
  logic [NUM_KEYS-1:0] cov_wr_slot;
  logic                cov_load;
  always_comb begin
    cov_release = 1'b0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      cov_release = cov_release ||
          (req_valid_i[c] && req_ready_i[c] && (req_i[c].op == KEY_REQ_RELEASE));
    end
  end
  assign cov_beat    = (beat_valid_i & beat_ready_i) != '0;
  assign cov_waiting = slot_pending_i & slot_held_i;
  assign cov_wr_slot = NUM_KEYS'(1) << op_wr_slot_i;
  assign cov_load    = load_valid_i && load_ready_i;
  logic cov_ld_pending;  // the load's slot is pending
  logic cov_ld_held;  // the load's slot is held by a lane
  assign cov_ld_pending = (int'(load_i.slot) < NUM_KEYS) && slot_pending_i[SlotW'(load_i.slot)];
  assign cov_ld_held = (int'(load_i.slot) < NUM_KEYS) && slot_held_i[SlotW'(load_i.slot)];

  `define HCE_COV(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  `HCE_COV(UC3_KEY_STORE_UNIT__ACQUIRE_ANSWER, rsp_valid_i != '0)
  `HCE_COV(UC3_KEY_STORE_UNIT__FETCH_BEAT, cov_beat)
  `HCE_COV(UC3_KEY_STORE_UNIT__RELEASE, cov_release)
  `HCE_COV(UC3_KEY_STORE_UNIT__KILL, key_kill_i != '0)
  `HCE_COV(UC3_KEY_STORE_UNIT__WAIT_FOR_HOLDERS, cov_waiting != '0)
  `HCE_COV(UC3_KEY_STORE_UNIT__SLOT_WRITE, op_wr_i)
  `HCE_COV(UC3_KEY_STORE_UNIT__SCRUB_WRITE_BACK, ram_users_i[1])
  `HCE_COV(UC3_KEY_NONBLOCK__WRITE_BESIDE_WAIT, op_wr_i && ((cov_waiting & ~cov_wr_slot) != '0))
  `HCE_COV(UC3_KEY_NONBLOCK__BEAT_BESIDE_WAIT, cov_beat && (cov_waiting != '0))
  `HCE_COV(UC3_KEY_HYGIENE__LOAD_OF_PENDING_SLOT, cov_load && !load_i.zeroize && cov_ld_pending)
  `HCE_COV(UC3_KEY_HYGIENE__ZEROIZE_OF_HELD_SLOT, cov_load && load_i.zeroize && cov_ld_held)

  `undef HCE_COV

endmodule
