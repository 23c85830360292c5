// hce_cluster_midtag: the CHAIN midstate that a cluster's core keeps across jobs.
// Function : a tag (valid, context slot, algorithm) of what the core's midstate store and lane
//            0's padding count base hold. Set when lane 0's restore of a SHA-384/512 or Keccak
//            CHAIN midstate ends OK (that restore wrote the store and the base). Cleared by the
//            accept of any job that is not a CHAIN job of the same slot and algorithm (another
//            job may restore into the store or the base, or clear them), by a kill of lane 0's
//            job (its CORE_CLEAR zeroes the store) and by reset; a CHAIN job that ends normally
//            keeps the store (its CORE_CLEAR has mid set). mid_kept_o: the offered job may start
//            from the store (pass 0 PASS_INIT_MID, no restore), when the dispatcher found the
//            slot's record on this core (ctx_resident: no save or invalidation of the slot
//            since, the store's slot valid) and the tag matches. A flipped store bit is caught
//            by the pass's midstate check, which reloads it from the context store.
// Latency  : mid_kept_o combinational from the offered job and the tag flops; the tag changes
//            at the edge after its event; a kill wins over a set in the same cycle (no accept
//            meets the end of a running lane 0 job's restore: that job owns the core).
// Handshake: none (levels and pulses).
module hce_cluster_midtag
  import hce_pkg::*;
(
    input  logic                      clk_i,         // eclk
    input  logic                      rst_ni,        // active low
    // Offered job and its accept
    input  hce_op_e                   job_op_i,      // operation of the job offered
    input  hce_alg_e                  job_alg_i,     // ... algorithm
    input  logic     [           7:0] job_slot_i,    // ... context slot
    input  logic                      job_res_i,     // ... ctx_resident (dispatcher record hit)
    input  logic                      job_accept_i,  // taken (either lane)
    output logic                      mid_kept_o,    // its pass 0 may use the store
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

  assign job_wide_chain = (job_op_i == OP_CHAIN) && !alg_is_sha256_family(job_alg_i);
  assign job_match = tag_valid_q && job_wide_chain && (job_alg_i == tag_alg_q) &&
      (job_slot_i == 8'(tag_slot_q));
  assign mid_kept_o = job_match && job_res_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
    end else if (kill_i) begin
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
