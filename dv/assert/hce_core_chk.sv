// hce_core_chk: protocol and select checker of the unified core (concurrent SVA, bound).
// Function : command and digest handshakes (valid held and payload stable until ready), the
//            save/restore port used only while the core is idle, block-buffer word indexes in
//            range (a schedule-word pair write in one half), parity reports naming a group
//            and a bank lane (both halves in error count as two groups), and mutually
//            exclusive state-bank sources (the window R0..R15 and the working variables
//            R16..R23 each take at most one source per cycle); midstate reports naming a group
//            and a word like the parity reports, a CORE_INIT with mid loading every lane it
//            writes from the midstate store; a chain block-buffer patch only with the chaining
//            update idle and never beside a padding write or a CORE_CLEAR of its half, its
//            feedback mask inside the feedback window (64 bytes from fb_off; lane 1 32).
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_core_chk
  import hce_pkg::*;
(
    input logic                                             clk_i,          // eclk
    input logic                                             rst_ni,         // reset, active low
    // Command
    input logic                                             cmd_valid_i,    // command offered
    input logic                                             cmd_ready_i,    // command accepted
    input hce_core_cmd_t                                    cmd_i,          // command
    input logic                                             busy_i,         // core busy
    // Block buffer
    input logic                                             bb_wr_valid_i,  // word write
    input logic          [            4:0]                  bb_wr_idx_i,    // word index
    input logic          [      LANES-1:0]                  bb_wr_mask_i,   // half mask
    // Digest copy
    input logic                                             dig_valid_i,    // digest offered
    input logic                                             dig_ready_i,    // digest taken
    input logic          [  BLK_WORDS-1:0][     WORD_W-1:0] dig_words_i,    // digest words
    // Save/restore
    input logic                                             st_rd_en_i,     // save read
    input logic                                             st_wr_en_i,     // restore write
    // Parity
    input logic          [      LANES-1:0]                  par_err_i,      // parity report
    input logic          [      LANES-1:0][            1:0] par_grp_i,      // groups in error
    input logic          [      LANES-1:0][STATE_IDX_W-1:0] par_lane_i,     // lowest lane in error
    input logic          [      LANES-1:0]                  par_multi_i,    // two or more groups
    // Midstate parity
    input logic          [      LANES-1:0]                  mid_bad_i,      // midstate error
    input logic          [      LANES-1:0][            1:0] mid_grp_i,      // groups in error
    input logic          [      LANES-1:0][STATE_IDX_W-1:0] mid_word_i,     // lowest word
    input logic          [      LANES-1:0]                  mid_multi_i,    // two or more groups
    input logic                                             init_mid_i,     // CORE_INIT with mid
    input logic                                             bank_inj_i,     // bank flip stored
    input logic          [STATE_WORDS-1:0][     WORD_W-1:0] bank_lane_i,    // bank lanes
    input logic          [STATE_WORDS-1:0][     WORD_W-1:0] mid_words_i,    // midstate words
    // State-bank sources
    input logic                                             clear_i,        // CORE_CLEAR
    input logic                                             init_sha_i,     // SHA-2 IV load
    input logic                                             init_kec_i,     // Keccak zero
    input logic                                             st_wr_sha_i,    // restore into a..h
    input logic                                             st_wr_kec_i,    // restore into a lane
    input logic                                             sha_load_i,     // window load
    input logic                                             sha_step_i,     // window shift
    input logic                                             sha_round_i,    // SHA-2 round
    input logic                                             chain_step_i,   // chaining step
    input logic                                             kec_round_i,    // Keccak round
    input logic          [      LANES-1:0]                  patch_we_i,     // chain patch
    input hce_bb_patch_t [      LANES-1:0]                  patch_i         // ... its fields
);

  localparam int unsigned WIN_SRC = 6;
  localparam int unsigned WORK_SRC = 8;

  logic [ WIN_SRC-1:0] win_sel;
  logic [WORK_SRC-1:0] work_sel;

  assign win_sel = {clear_i, init_kec_i, st_wr_kec_i, kec_round_i, sha_load_i, sha_step_i};
  assign work_sel = {
    clear_i,
    init_kec_i,
    st_wr_kec_i,
    kec_round_i,
    init_sha_i,
    st_wr_sha_i,
    sha_round_i,
    chain_step_i
  };

  hce_hs_chk #(
      .WIDTH($bits(hce_core_cmd_t))
  ) u_cmd_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cmd_valid_i),
      .ready_i(cmd_ready_i),
      .data_i (cmd_i)
  );

  hce_hs_chk #(
      .WIDTH(BLK_WORDS * WORD_W)
  ) u_dig_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dig_valid_i),
      .ready_i(dig_ready_i),
      .data_i (dig_words_i)
  );

  hce_onehot_chk #(
      .N(WIN_SRC)
  ) u_win_sel_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b0),
      .vec_i (win_sel)
  );

  hce_onehot_chk #(
      .N(WORK_SRC)
  ) u_work_sel_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b0),
      .vec_i (work_sel)
  );

  // The save/restore port is used only while no command runs or waits.
  a_st_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (st_rd_en_i || st_wr_en_i) |-> !busy_i)
  else $error("hce_core_chk: save/restore port used while the core is busy");

  // Block-buffer writes address words 0..20, or a schedule-word pair (index 24..31) of one
  // 32-bit half.
  a_bb_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bb_wr_valid_i |-> (bb_wr_idx_i < 5'(BLK_WORDS)) ||
      ((bb_wr_idx_i[4:3] == 2'b11) && (bb_wr_mask_i inside {2'b01, 2'b10})))
  else $error("hce_core_chk: block-buffer word index out of range, or a pair write of two halves");

  // A parity report names at least one 32-bit group, and a silent lane names none.
  for (genvar l = 0; l < LANES; l++) begin : gen_par
    a_par_grp :
    assert property (@(posedge clk_i) disable iff (!rst_ni) par_err_i[l] == (par_grp_i[l] != 2'b00))
    else $error("hce_core_chk: parity report and group bits disagree");

    a_par_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        par_err_i[l] ? (par_lane_i[l] < STATE_IDX_W'(STATE_WORDS)) : (par_lane_i[l] == '0))
    else $error("hce_core_chk: parity report names no bank lane, or a silent lane names one");

    a_par_multi :
    assert property (@(posedge clk_i) disable iff (!rst_ni) par_multi_i[l] |-> par_err_i[l])
    else $error("hce_core_chk: multi-group flag without a parity report");

    a_par_halves_multi :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (par_grp_i[l] == 2'b11) |-> par_multi_i[l])
    else $error("hce_core_chk: both halves in error not reported as two groups");
  end

  // A midstate report names at least one group and a word of the store; a silent lane names
  // neither.
  for (genvar l = 0; l < LANES; l++) begin : gen_mid
    a_mid_grp :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mid_bad_i[l] == (mid_grp_i[l] != 2'b00))
    else $error("hce_core_chk: midstate report and group bits disagree");

    a_mid_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mid_bad_i[l] ? (mid_word_i[l] < STATE_IDX_W'(STATE_WORDS)) : (mid_word_i[l] == '0))
    else $error("hce_core_chk: midstate report names no word, or a silent lane names one");

    a_mid_multi :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!mid_multi_i[l] || mid_bad_i[l]) && ((mid_grp_i[l] != 2'b11) || mid_multi_i[l]))
    else $error("hce_core_chk: midstate multi-group flag inconsistent with its groups");
  end

  // A Keccak CORE_INIT with mid loads every lane from the store (SHA-2: a..h through the IV
  // path, checked by the unit benches' digests); a state-bank injection may take that write.
  a_mid_kec_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (init_mid_i && init_kec_i) |=> (bank_lane_i == $past(
      mid_words_i
  )) || bank_inj_i)
  else $error("hce_core_chk: Keccak CORE_INIT with mid did not load the midstate");

  // The chain patch reads the finished chaining value and owns its half of the buffer: the
  // padding unit writes nothing into that half in its cycle, and no clear of it runs.
  for (genvar l = 0; l < LANES; l++) begin : gen_patch
    a_patch_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        patch_we_i[l] |-> !chain_step_i && !clear_i && !(bb_wr_valid_i && bb_wr_mask_i[l]))
    else $error("hce_core_chk: block-buffer patch beside a chaining step, clear or write");

    // The block buffer rotates the step output instead of shifting it: a byte outside the
    // window would take a wrapped output byte instead of zero.
    logic [BB_BYTES-1:0] fb_out;  // fb_be bits outside the window
    always_comb begin
      for (int unsigned p = 0; p < BB_BYTES; p++) begin
        fb_out[p] = patch_i[l].fb_be[p] && ((9'(p) < {1'b0, patch_i[l].fb_off}) ||
            (9'(p) >= ({1'b0, patch_i[l].fb_off} + ((l == 0) ? 9'd64 : 9'd32))));
      end
    end

    a_patch_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni) patch_we_i[l] |-> (fb_out == '0))
    else $error("hce_core_chk: block-buffer patch mask outside the feedback window");
  end

  // The Keccak round and the SHA-2 datapath never run in the same cycle.
  a_kec_sha_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kec_round_i |-> !(sha_load_i || sha_step_i || chain_step_i))
  else $error("hce_core_chk: Keccak round overlaps SHA-2 work");

endmodule
