// hce_cluster_midtag: the CHAIN midstate that a cluster's core keeps across jobs.
// Function : a tag (valid, context slot, algorithm) of what the core's midstate store and lane
//            0's padding count base hold, set when lane 0's restore of a SHA-384/512 or Keccak
//            CHAIN midstate ends OK; cleared by the accept of a job that is not a CHAIN job of
//            that slot and algorithm, by a kill of lane 0's job and by a clear of the store.
//            mid_kept_o: the offered job starts from the store (tag match, ctx_resident). The
//            store is held from a CORE_CLEAR with mid (a CHAIN job kept it) until a CORE_CLEAR
//            without mid of both halves; while held, an offer that does not match waits
//            (hold_o) and, with both lanes idle, rel_req_o asks lane 0 for that release clear;
//            so does an idle of MID_RELEASE_IDLE cycles without an offer (no successor).
// Latency  : mid_kept_o, hold_o and rel_req_o combinational from the offered job and flops;
//            the tag and the hold change at the edge after their event; a kill wins over a set.
// Handshake: rel_req_o is held until zero_gnt_i (the release clear granted).
module hce_cluster_midtag
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input  logic                      clk_i,         // eclk
    input  logic                      rst_ni,        // active low
    // Offered job and its accept
    input  hce_op_e                   job_op_i,      // operation of the job offered
    input  hce_alg_e                  job_alg_i,     // ... algorithm
    input  logic     [           7:0] job_slot_i,    // ... context slot
    input  logic                      job_res_i,     // ... ctx_resident (dispatcher record hit)
    input  logic                      job_valid_i,   // a job offered
    input  logic                      job_accept_i,  // taken (either lane)
    output logic                      mid_kept_o,    // its pass 0 may use the store
    output logic                      hold_o,        // the offer waits for the release clear
    // Store hold and release
    input  logic                      lanes_idle_i,  // no job on either lane
    input  logic                      keep_gnt_i,    // CORE_CLEAR with mid granted (kept)
    input  logic                      zero_gnt_i,    // CORE_CLEAR of both halves, no mid
    output logic                      rel_req_o,     // release CORE_CLEAR due (lane 0)
    output logic                      held_o,        // the store holds a kept midstate
    // Lane 0
    input  logic                      rst_ok_i,      // a restore of the lane ended OK
    input  logic                      chain_wide_i,  // the lane runs a SHA-384/512 or Keccak CHAIN
    input  logic     [CTX_SLOT_W-1:0] slot_i,        // ... its context slot
    input  hce_alg_e                  alg_i,         // ... its algorithm
    input  logic                      kill_i         // the lane's job was killed
);

  logic                      tag_valid_q;
  logic     [CTX_SLOT_W-1:0] tag_slot_q;
  hce_alg_e                  tag_alg_q;
  logic                      job_wide_chain;
  logic                      job_match;
  logic                      held_q;
  logic                      idle_wait;
  logic                      idle_tmo;
  logic     [           7:0] idle_cnt_q;

  if (MID_RELEASE_IDLE != 256) begin : gen_err_idle
    $error("hce_cluster_midtag: the idle counter is 8 bits (MID_RELEASE_IDLE 256)");
  end

  assign job_wide_chain = (job_op_i == OP_CHAIN) && !alg_is_sha256_family(job_alg_i);
  assign job_match = tag_valid_q && job_wide_chain && (job_alg_i == tag_alg_q) &&
      (job_slot_i == 8'(tag_slot_q));
  assign mid_kept_o = job_match && job_res_i;

  // Release of a held store: with both lanes idle once nothing may use it (tag cleared by a
  // kill), an offer that does not match, or MID_RELEASE_IDLE idle cycles without an offer.
  // The offer waits until the clear is granted, so no job runs beside the release clear.
  assign idle_wait = held_q && tag_valid_q && lanes_idle_i && !job_valid_i;
  assign idle_tmo = (idle_cnt_q == 8'(MID_RELEASE_IDLE - 1));
  assign rel_req_o = held_q && lanes_idle_i &&
      (!tag_valid_q || (job_valid_i && !job_match) || idle_tmo);
  assign hold_o = held_q && (!job_match || rel_req_o);
  assign held_o = held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      idle_cnt_q <= '0;
    end else begin
      if (keep_gnt_i) begin
        held_q <= 1'b1;
      end else if (zero_gnt_i) begin
        held_q <= 1'b0;
      end
      if (!idle_wait) begin
        idle_cnt_q <= '0;
      end else if (!idle_tmo) begin
        idle_cnt_q <= idle_cnt_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
    end else if (kill_i || zero_gnt_i) begin
      tag_valid_q <= 1'b0;
    end else if (rst_ok_i && chain_wide_i) begin
      tag_valid_q <= 1'b1;
    end else if (job_accept_i && !job_match) begin
      tag_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ok_i && chain_wide_i) begin
      tag_slot_q <= slot_i;
      tag_alg_q  <= alg_i;
    end
  end

endmodule
