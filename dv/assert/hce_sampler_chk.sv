// hce_sampler_chk: protocol checker and cover points of the rejection sampler.
// Function : output channel: a stalled word is held (valid and payload) unless the lane is
//            killed; a burst once started has its next word offered in every cycle up to its
//            burst_end (it never waits for input); DATA words of 2..8 bytes, even counts; the
//            input is always taken once N are kept or after a kill. Cover points: candidates kept
//            per squeeze word, 0 to the maximum of each group size (16, 8, 6, 4, 3), one bin per
//            count; output stalls and input gaps; standard and edge parameter sets taken.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only (bound with .* to the sampler's ports and stage signals).
module hce_sampler_chk
  import hce_pkg::*;
(
    input logic                     clk_i,        // eclk
    input logic                     rst_ni,       // eclk reset, active low
    input logic                     start_i,      // SAMPLE job accepted
    input hce_sample_params_t       params_i,     // ... its parameters
    input logic                     kill_i,       // lane killed
    input logic                     full_o,       // N kept
    input logic                     killed_q,     // job killed
    input logic                     in_valid_i,   // squeeze word offered
    input logic                     in_ready_o,   // ... taken
    input logic                     out_valid_o,  // DATA word offered
    input logic                     out_ready_i,  // ... taken
    input hce_out_word_t            out_o,        // ... payload
    input logic                     s2_valid_q,   // compare row valid
    input logic                     s2_adv,       // ... moves on
    input logic               [4:0] word_cnt,     // ... kept candidates of the word
    input logic               [2:0] grp_q         // group size code (4, 8, 12, 16, 24)
);

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !kill_i |=> out_valid_o || kill_i)
  else $error("hce_sampler_chk: output word dropped before the transfer");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !kill_i |=> kill_i || $stable(
      out_o
  ))
  else $error("hce_sampler_chk: output word changed before the transfer");

  // A started burst never waits for input: its next word is there in the next cycle.
  a_burst_dense :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_ready_i && !out_o.burst_end |=> out_valid_o || kill_i)
  else $error("hce_sampler_chk: burst interrupted");

  a_nbytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (out_o.nbytes >= 4'd2) && (out_o.nbytes <= 4'd8) && !out_o.nbytes[0] &&
                      (out_o.kind == OUT_DATA))
  else $error("hce_sampler_chk: output word byte count out of range");

  a_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (full_o || killed_q || kill_i) |-> in_ready_o)
  else $error("hce_sampler_chk: input refused after N kept or after a kill");

  // Cover points (make coverage, --coverage-user). Kept candidates per word, per group size:
  // one coverpoint per size with a bin per count (generated cover properties would be folded
  // into one point). Backpressure: an output word stalled, and no input word while a job is
  // still sampling.
  logic cov_adv;
  logic cov_active_q;  // a job has taken an input word and has not ended
  assign cov_adv = rst_ni && s2_valid_q && s2_adv;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_active_q <= 1'b0;
    end else if (full_o || killed_q || kill_i) begin
      cov_active_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      cov_active_q <= 1'b1;
    end
  end

  // The simulator's covergroup implementation declares members that -Wall reports as unused.
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_kept @(posedge clk_i);
    SAMPLE_KEPT_PER_WORD__G4: coverpoint word_cnt iff (cov_adv && grp_q == 3'd0) {
      bins n[] = {[0 : 16]};
    }
    SAMPLE_KEPT_PER_WORD__G8: coverpoint word_cnt iff (cov_adv && grp_q == 3'd1) {
      bins n[] = {[0 : 8]};
    }
    SAMPLE_KEPT_PER_WORD__G12: coverpoint word_cnt iff (cov_adv && grp_q == 3'd2) {
      bins n[] = {[0 : 6]};
    }
    SAMPLE_KEPT_PER_WORD__G16: coverpoint word_cnt iff (cov_adv && grp_q == 3'd3) {
      bins n[] = {[0 : 4]};
    }
    SAMPLE_KEPT_PER_WORD__G24: coverpoint word_cnt iff (cov_adv && grp_q == 3'd4) {
      bins n[] = {[0 : 3]};
    }
  endgroup

  cg_kept u_cg_kept = new();
  /* verilator lint_on UNUSEDSIGNAL */

  SAMPLE_BACKPRESSURE__OUT_STALL :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i);

  // Parameter sets of the standards and at their edges, as the sampler takes a job (the same
  // parts are seen at the top level in hce_cov_job_chk; a part counts where it is hit).
  logic unused_params;  // the reserved bytes of the parameters
  assign unused_params = ^params_i.rsvd;
  logic cov_kem;  // ML-KEM SampleNTT: g = w = 12, q = 3329
  logic cov_dsa;  // ML-DSA RejNTTPoly: g = 24, w = 23, q = 8380417
  logic cov_q2w;  // q = 2^w
  assign cov_kem = params_i.group_bits == 8'd12 && params_i.width_bits == 8'd12 &&
      params_i.modulus == 32'd3329;
  assign cov_dsa = params_i.group_bits == 8'd24 && params_i.width_bits == 8'd23 &&
      params_i.modulus == 32'd8380417;
  assign cov_q2w = params_i.width_bits <= 8'd24 &&
      params_i.modulus == (32'd1 << params_i.width_bits);

  `define HCE_COV(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  `HCE_COV(SAMPLE_STANDARDS__ML_KEM_NTT, start_i && cov_kem)
  `HCE_COV(SAMPLE_STANDARDS__ML_DSA_NTT, start_i && cov_dsa)
  `HCE_COV(SAMPLE_STANDARDS__ML_DSA_ETA2, start_i && params_i.coef_fmt[5:4] == SAMPLE_MAP_ETA2)
  `HCE_COV(SAMPLE_STANDARDS__ML_DSA_ETA4, start_i && params_i.coef_fmt[5:4] == SAMPLE_MAP_ETA4)
  `HCE_COV(SAMPLE_EDGES__W_1, start_i && params_i.width_bits == 8'd1)
  `HCE_COV(SAMPLE_EDGES__W_G, start_i && params_i.width_bits == params_i.group_bits)
  `HCE_COV(SAMPLE_EDGES__Q_1, start_i && params_i.modulus == 32'd1)
  `HCE_COV(SAMPLE_EDGES__Q_2W, start_i && cov_q2w)
  `HCE_COV(SAMPLE_EDGES__N_1, start_i && params_i.coef_count == 16'd1)
  `HCE_COV(SAMPLE_EDGES__N_MAX, start_i && params_i.coef_count == 16'(SAMPLE_COEF_MAX))

  `undef HCE_COV

  SAMPLE_BACKPRESSURE__IN_GAP :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cov_active_q && !in_valid_i && !full_o && !killed_q);


endmodule
