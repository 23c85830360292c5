// hce_cluster_lane: job fields and output position of the two lanes of one cluster.
// Function : holds each lane's job fields (loaded on accept, datapath registers with enables),
//            the current pass (INIT source, feedback DIGEST and its length), the output position
//            (bytes left, squeeze skip, bytes of the block still available, position after the
//            last DIGEST) and the metadata of the lane's kept context; frames the padding job of
//            a lane's later start (MAC key prefix, HMAC outer pass, CHAIN/TREE pass) and forms
//            the lane's squeeze command and save/restore fields from them. Compares a resident
//            job and a resident MAC part's key with the kept context.
// Latency  : fields load in the cycle of their event (accept, key answer, restore, pass or
//            DIGEST grant, save); the commands, fields and compares are combinational.
// Handshake: none; the lane control gives the events and grants.
module hce_cluster_lane
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input  logic                                           clk_i,               // eclk
    // Accept (from the job decode)
    input  logic              [LANES-1:0]                  lane_accept_i,       // new job
    input  hce_core_job_t                                  job_i,               // job
    input  logic                                           job_resident_i,      // resident
    input  logic                                           dec_supported_i,     // runs
    input  logic                                           dec_sqz_i,           // squeeze part
    input  logic                                           dec_part_i,          // non-final
    input  logic                                           dec_cont_i,          // continues
    input  logic                                           dec_first_i,         // first part
    input  logic                                           dec_mac_i,           // HMAC/KMAC
    input  logic                                           dec_kmac_i,          // KMAC
    input  logic                                           dec_pass_i,          // CHAIN/TREE
    input  logic                                           dec_tree_i,          // TREE
    input  logic                                           dec_cts_i,           // uses cts
    input  logic                                           dec_outer_i,         // HMAC outer
    input  logic                                           dec_plain_i,         // plain cSHAKE
    input  logic                                           dec_save_sqz_i,      // save sqz
    input  logic              [LEN_W-1:0]                  dec_out_len_i,       // out bytes
    // Lane events and grants (from the lane control)
    input  logic              [LANES-1:0]                  lane_in_pass_i,      // LS_PASS
    input  logic              [LANES-1:0]                  lane_in_save_i,      // LS_SAVE
    input  logic              [LANES-1:0]                  lane_init_done_i,    // INIT granted
    input  logic              [LANES-1:0]                  lane_outer_i,        // outer due
    input  logic              [LANES-1:0]                  lane_to_output_i,    // to output
    input  logic              [LANES-1:0]                  lane_to_outer_i,     // to outer
    input  logic              [LANES-1:0]                  lane_digest_gnt_i,   // DIGEST
    input  logic              [LANES-1:0]                  lane_start_gnt_i,    // pad start
    input  logic              [LANES-1:0]                  lane_pass_gnt_i,     // pass taken
    input  logic              [LANES-1:0]                  lane_rst_ok_i,       // restored
    input  logic              [LANES-1:0]                  lane_save_ok_i,      // saved
    // Chain and tree sequencer pass descriptors
    input  hce_cts_pass_t     [LANES-1:0]                  cts_ctrl_pass_i,     // pass
    // Key-store answers
    input  logic              [LANES-1:0]                  key_ok_i,            // ACQUIRE ok
    input  logic              [LANES-1:0][KEY_BYTES_W-1:0] key_ctrl_rsp_len_i,  // ... len
    input  logic              [LANES-1:0][            7:0] key_ctrl_rsp_gen_i,  // ... gen
    // Restored metadata
    input  hce_ctx_meta_t                                  ctx_lane_meta_i,     // meta
    // Job fields to the lane control
    output logic              [LANES-1:0][   JOB_ID_W-1:0] job_id_o,            // job id
    output hce_alg_e          [LANES-1:0]                  job_alg_o,           // alg
    output logic              [LANES-1:0][ CTX_SLOT_W-1:0] job_slot_o,          // ctx slot
    output logic              [LANES-1:0]                  job_part_o,          // non-final
    output logic              [LANES-1:0]                  job_sqz_o,           // squeeze part
    output logic              [LANES-1:0]                  job_save_sqz_o,      // save sqz
    output logic              [LANES-1:0]                  job_mac_o,           // HMAC/KMAC
    output logic              [LANES-1:0]                  job_kmac_o,          // KMAC
    output logic              [LANES-1:0]                  job_pass_o,          // CHAIN/TREE
    output logic              [LANES-1:0]                  job_tree_o,          // TREE
    output logic              [LANES-1:0]                  job_cts_o,           // uses cts
    output logic              [LANES-1:0]                  job_src_cts_o,       // msg: cts
    output logic              [LANES-1:0]                  job_mid_o,           // INIT mid
    output logic              [LANES-1:0]                  job_fb_pass_o,       // feedback
    // Output position
    output logic              [LANES-1:0]                  pos_used_o,          // skip = rate
    output logic              [LANES-1:0]                  pos_more_o,          // not last
    output logic              [LANES-1:0]                  pos_final_gnt_o,     // last DIGEST
    output hce_sqz_cmd_t      [LANES-1:0]                  lane_sqz_cmd_o,      // squeeze
    // Padding job of a later start
    output hce_pad_job_t      [LANES-1:0]                  late_job_o,          // framing
    // Save/restore fields and kept context
    output hce_ctx_lane_req_t [LANES-1:0]                  lane_ctx_o,          // fields
    output logic              [LANES-1:0]                  cm_match_o,          // job fits
    output logic              [LANES-1:0]                  cm_key_bad_o,        // other key
    output logic              [LANES-1:0]                  cm_wide_o            // both halves
);

  // Job fields (datapath, loaded on accept)
  logic [LANES-1:0][JOB_ID_W-1:0] job_id_q;
  hce_alg_e [LANES-1:0] alg_q;
  hce_op_e [LANES-1:0] op_q;
  logic [LANES-1:0][CTX_SLOT_W-1:0] slot_q;
  logic [LANES-1:0] part_q;  // non-final part: save the absorb state
  logic [LANES-1:0] sqz_job_q;  // squeeze part: restore a squeeze-phase context
  logic [LANES-1:0] save_sqz_q;  // save the squeeze state after the output
  logic [LANES-1:0] plain_q;  // cSHAKE with empty N and S
  logic [LANES-1:0] cont_q;  // continues a saved context
  logic [LANES-1:0] first_q;  // MAC part that frames the key prefix
  logic [LANES-1:0] mac_q;  // HMAC or KMAC
  logic [LANES-1:0] kmac_q;
  logic [LANES-1:0] xof_q;  // KMACXOF
  logic [LANES-1:0] pass_q;  // CHAIN or TREE
  logic [LANES-1:0] tree_q;
  logic [LANES-1:0] cts_q;  // the job uses the chain and tree sequencer
  logic [LANES-1:0] src_empty_q;
  logic [LANES-1:0] src_cts_q;  // the padding unit takes the lane's message from the cts
  logic [LANES-1:0][15:0] s_len_q;  // KMAC: customization string bytes
  logic [LANES-1:0][KEY_ID_W-1:0] key_slot_q;
  logic [LANES-1:0][KEY_BYTES_W-1:0] key_len_q;
  logic [LANES-1:0][7:0] key_gen_q;
  logic [LANES-1:0][LEN_W-1:0] out_len_q;
  logic [LANES-1:0][LEN_W-1:0] out_rem_q;
  logic [LANES-1:0][7:0] rate_q;
  logic [LANES-1:0][7:0] skip_q;  // bytes of the current block already output
  logic [LANES-1:0][7:0] avail_q;  // rate - skip
  logic [LANES-1:0][7:0] pos_q;  // squeeze position after the last DIGEST
  // Current pass
  logic [LANES-1:0] mid_q;  // CORE_INIT from the midstate store
  logic [LANES-1:0] fb_pass_q;  // the pass's DIGEST feeds back to the cts
  logic [LANES-1:0][7:0] fb_len_q;  // ... bytes
  logic [LANES-1:0] rem_more;
  logic [LANES-1:0][LEN_W-1:0] rem_after;
  logic [LANES-1:0][7:0] chunk_bytes;

  // Kept context of a lane (residency)
  hce_alg_e [LANES-1:0] cm_alg_q;
  hce_op_e [LANES-1:0] cm_op_q;
  logic [LANES-1:0] cm_sqz_q;
  logic [LANES-1:0][7:0] cm_pos_q;
  logic [LANES-1:0] cm_plain_q;
  logic [LANES-1:0][CTX_SLOT_W-1:0] cm_slot_q;  // slot the kept context was saved to
  logic [LANES-1:0][KEY_ID_W-1:0] cm_key_slot_q;
  logic [LANES-1:0][7:0] cm_key_gen_q;

  for (genvar l = 0; l < LANES; l++) begin : gen_job
    always_ff @(posedge clk_i) begin
      if (lane_accept_i[l]) begin
        job_id_q[l]    <= job_i.job_id;
        alg_q[l]       <= job_i.alg;
        op_q[l]        <= job_i.op;
        slot_q[l]      <= job_i.ctx_slot[CTX_SLOT_W-1:0];
        part_q[l]      <= dec_part_i;
        sqz_job_q[l]   <= dec_sqz_i;
        save_sqz_q[l]  <= dec_save_sqz_i;
        plain_q[l]     <= job_resident_i ? cm_plain_q[l] : dec_plain_i;
        cont_q[l]      <= dec_cont_i;
        first_q[l]     <= dec_first_i && dec_mac_i;
        mac_q[l]       <= dec_supported_i && dec_mac_i;
        kmac_q[l]      <= dec_kmac_i;
        xof_q[l]       <= job_i.flags.xof;
        pass_q[l]      <= dec_pass_i;
        tree_q[l]      <= dec_tree_i;
        cts_q[l]       <= dec_supported_i && dec_cts_i;
        src_empty_q[l] <= (job_i.src_len == '0);
        src_cts_q[l]   <= dec_pass_i;
        s_len_q[l]     <= job_i.aux_len1;
        key_slot_q[l]  <= job_i.key_slot;
        out_len_q[l]   <= dec_out_len_i;
        rate_q[l]      <= alg_block_bytes(job_i.alg);
        avail_q[l]     <= alg_block_bytes(job_i.alg);
        skip_q[l]      <= job_resident_i ? cm_pos_q[l] : 8'd0;
        pos_q[l]       <= '0;
        out_rem_q[l]   <= dec_out_len_i;
        mid_q[l]       <= 1'b0;
        fb_pass_q[l]   <= dec_outer_i;
        fb_len_q[l]    <= alg_digest_bytes(job_i.alg);
      end else begin
        if (key_ok_i[l]) begin
          key_len_q[l] <= key_ctrl_rsp_len_i[l];
          key_gen_q[l] <= key_ctrl_rsp_gen_i[l];
        end
        if (lane_rst_ok_i[l] && !pass_q[l]) begin
          plain_q[l] <= ctx_lane_meta_i.flags[1];
          skip_q[l]  <= ctx_lane_meta_i.sqz_pos;
        end
        // A pass taken from the chain and tree sequencer.
        if (lane_pass_gnt_i[l]) begin
          mid_q[l]     <= (cts_ctrl_pass_i[l].init == PASS_INIT_MID);
          fb_pass_q[l] <= !cts_ctrl_pass_i[l].last;
          fb_len_q[l]  <= cts_ctrl_pass_i[l].fb_bytes;
        end
        // The HMAC outer pass: message from the cts, output DIGEST.
        if (lane_start_gnt_i[l] && lane_outer_i[l]) begin
          src_cts_q[l] <= 1'b1;
        end
        if (lane_to_outer_i[l]) begin
          fb_pass_q[l] <= 1'b0;
        end
        // Entering the output of a squeeze part: the rest of the saved block, or (used up)
        // a whole block after the permutation.
        if (lane_to_output_i[l] && sqz_job_q[l]) begin
          if (skip_q[l] == rate_q[l]) begin
            skip_q[l] <= '0;
          end else begin
            avail_q[l] <= rate_q[l] - skip_q[l];
          end
        end
        if (lane_digest_gnt_i[l] && !fb_pass_q[l]) begin
          out_rem_q[l] <= rem_after[l];
          pos_q[l]     <= skip_q[l] + chunk_bytes[l];
          skip_q[l]    <= '0;
          avail_q[l]   <= rate_q[l];
        end
      end
    end

    // Kept context: metadata of the last save (or restore) of the lane.
    always_ff @(posedge clk_i) begin
      if (lane_save_ok_i[l]) begin
        cm_alg_q[l]      <= alg_q[l];
        cm_op_q[l]       <= op_q[l];
        cm_sqz_q[l]      <= save_sqz_q[l];
        cm_pos_q[l]      <= pos_q[l];
        cm_plain_q[l]    <= plain_q[l];
        cm_slot_q[l]     <= slot_q[l];
        cm_key_slot_q[l] <= key_slot_q[l];
        cm_key_gen_q[l]  <= key_gen_q[l];
      end
    end

    assign cm_wide_o[l] = !alg_is_sha256_family(cm_alg_q[l]);
    // A resident job continues the context kept by the lane; it must match, slot included (a
    // resident job naming another slot would continue the wrong session).
    assign cm_match_o[l] = (cm_alg_q[l] == job_i.alg) && (cm_op_q[l] == job_i.op) &&
        (cm_sqz_q[l] == dec_sqz_i) && (cm_slot_q[l] == job_i.ctx_slot[CTX_SLOT_W-1:0]);
    // A resident MAC part continues a kept context made with the same key.
    assign cm_key_bad_o[l] = lane_init_done_i[l] && cont_q[l] &&
        ((cm_key_slot_q[l] != key_slot_q[l]) || (cm_key_gen_q[l] != key_ctrl_rsp_gen_i[l]));

    // Squeeze command of a DIGEST: a feedback DIGEST squeezes fb_len bytes back to the chain
    // and tree sequencer; an output DIGEST one chunk of at most the rest of the block.
    assign rem_more[l] = !fb_pass_q[l] && (out_rem_q[l] > LEN_W'(avail_q[l]));
    assign rem_after[l] = out_rem_q[l] - LEN_W'(avail_q[l]);
    assign chunk_bytes[l] = fb_pass_q[l] ? fb_len_q[l] :
        rem_more[l] ? avail_q[l] : out_rem_q[l][7:0];
    assign pos_final_gnt_o[l] = lane_digest_gnt_i[l] && !rem_more[l] && !fb_pass_q[l];
    assign pos_more_o[l] = rem_more[l];
    assign pos_used_o[l] = (skip_q[l] == rate_q[l]);

    always_comb begin
      lane_sqz_cmd_o[l]        = '0;
      lane_sqz_cmd_o[l].job_id = job_id_q[l];
      lane_sqz_cmd_o[l].lane   = LANE_ID_W'(l);
      lane_sqz_cmd_o[l].alg    = alg_q[l];
      lane_sqz_cmd_o[l].skip   = skip_q[l];
      lane_sqz_cmd_o[l].nbytes = chunk_bytes[l];
      lane_sqz_cmd_o[l].last   = !rem_more[l] && !fb_pass_q[l];
      lane_sqz_cmd_o[l].fb     = fb_pass_q[l];
    end

    // Padding job of a later start: the MAC key prefix, the HMAC outer pass or a CHAIN/TREE
    // pass.
    always_comb begin
      late_job_o[l]         = '0;
      late_job_o[l].alg     = alg_q[l];
      late_job_o[l].key_len = key_len_q[l];
      late_job_o[l].s_len   = s_len_q[l];
      late_job_o[l].kmac_l  = xof_q[l] ? '0 : {out_len_q[l], 3'b000};
      if (lane_in_pass_i[l]) begin
        late_job_o[l].rebase = (cts_ctrl_pass_i[l].init == PASS_INIT_MID);
      end else if (lane_outer_i[l]) begin
        // HMAC outer pass: opad block, then the inner digest from the cts.
        late_job_o[l].mac = PAD_MAC_OPAD;
      end else begin
        late_job_o[l].src_empty = src_empty_q[l];
        late_job_o[l].resume    = cont_q[l];
        late_job_o[l].part      = part_q[l];
        late_job_o[l].kmac_tail = kmac_q[l] && !part_q[l];
        if (first_q[l]) begin
          late_job_o[l].mac = kmac_q[l] ? PAD_MAC_KMAC : PAD_MAC_IPAD;
        end
      end
    end

    // A CHAIN/TREE midstate is an absorb-phase HASH context; a MAC context carries the key
    // slot and the generation of the ACQUIRE answer.
    always_comb begin
      lane_ctx_o[l]          = '0;
      lane_ctx_o[l].slot     = slot_q[l];
      lane_ctx_o[l].alg      = alg_q[l];
      lane_ctx_o[l].op       = pass_q[l] ? OP_HASH : op_q[l];
      lane_ctx_o[l].sqz      = lane_in_save_i[l] ? save_sqz_q[l] : sqz_job_q[l];
      lane_ctx_o[l].sqz_pos  = pos_q[l];
      lane_ctx_o[l].plain    = plain_q[l];
      lane_ctx_o[l].mid      = pass_q[l];
      lane_ctx_o[l].key_slot = key_slot_q[l];
      lane_ctx_o[l].key_gen  = key_gen_q[l];
      lane_ctx_o[l].key_chk  = mac_q[l];
    end
  end

  assign job_id_o       = job_id_q;
  assign job_alg_o      = alg_q;
  assign job_slot_o     = slot_q;
  assign job_part_o     = part_q;
  assign job_sqz_o      = sqz_job_q;
  assign job_save_sqz_o = save_sqz_q;
  assign job_mac_o      = mac_q;
  assign job_kmac_o     = kmac_q;
  assign job_pass_o     = pass_q;
  assign job_tree_o     = tree_q;
  assign job_cts_o      = cts_q;
  assign job_src_cts_o  = src_cts_q;
  assign job_mid_o      = mid_q;
  assign job_fb_pass_o  = fb_pass_q;

endmodule
