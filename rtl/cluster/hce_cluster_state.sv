// hce_cluster_state: lane state machines of one core cluster (two lanes), in hce_cluster_ctrl.
// Function : per lane the pass state (hce_lane_state_e) and its flags: accept, key answer,
//            pass start, CORE_INIT grant, restore and save results, output chunks, HMAC outer
//            pass, clear and STATUS word; a kill skips to the clear or the status. It also
//            gives the transition terms the rest of the lane control uses (restore done, key
//            answer OK, save done, output begin, outer pass, status request and end) and the
//            valid bit of the lane's kept context.
// Latency  : registered state; the transition terms are combinational on the state, the
//            grants and the results of the cycle.
// Handshake: none of its own: the lane control's requests are levels held until granted;
//            status_req_o waits for status_gnt_i (hce_cluster_evt).
module hce_cluster_state
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input  logic                        clk_i,                  // eclk
    input  logic                        rst_ni,                 // low
    // Accept (hce_cluster_job)
    input  logic                        job_accept_i,           // a job is taken
    input  logic            [LANES-1:0] lane_accept_i,          // ... on the lane
    input  logic                        job_resident_i,         // kept context used
    input  logic                        dec_pairs_i,            // SHA-224/256 pairs
    input  logic                        dec_tree_pair_i,        // paired TREE
    input  logic                        dec_supported_i,        // function built
    input  logic                        dec_cont_i,             // restores
    input  logic                        dec_mac_i,              // HMAC or KMAC
    input  logic                        dec_pass_i,             // CHAIN or TREE
    // Job fields and output position (hce_cluster_job)
    input  logic            [LANES-1:0] job_part_i,             // non-final part
    input  logic            [LANES-1:0] job_sqz_i,              // squeeze part
    input  logic            [LANES-1:0] job_save_sqz_i,         // saves after output
    input  logic            [LANES-1:0] job_pass_i,             // CHAIN or TREE
    input  logic            [LANES-1:0] job_cts_i,              // uses the cts
    input  logic            [LANES-1:0] job_fb_pass_i,          // feedback DIGEST
    input  logic            [LANES-1:0] pos_used_i,             // saved block used
    input  logic            [LANES-1:0] pos_more_i,             // chunks remain
    input  logic            [LANES-1:0] pos_final_gnt_i,        // last DIGEST granted
    input  logic            [LANES-1:0] cm_match_i,             // kept context fits
    input  logic            [LANES-1:0] cm_key_bad_i,           // ... other key
    input  logic            [LANES-1:0] cm_wide_i,              // ... both halves
    // Padding starts, pass grants (hce_cluster_grant), kill events and status (hce_cluster_evt)
    input  logic            [LANES-1:0] start_gnt_i,            // padding started
    input  logic            [LANES-1:0] pass_gnt_i,             // pass taken
    input  hce_cts_pass_t   [LANES-1:0] pass_eff_i,             // ... as taken
    input  logic            [LANES-1:0] kill_evt_i,             // kill event
    input  logic            [LANES-1:0] status_gnt_i,           // STATUS loaded
    // Units
    input  logic            [LANES-1:0] lane_gnt_i,             // command granted
    input  logic            [LANES-1:0] lane_digest_i,          // ... a DIGEST
    input  logic            [LANES-1:0] lane_blk_gnt_i,         // block granted
    input  logic            [LANES-1:0] lane_untaken_i,         // block not captured
    input  logic            [LANES-1:0] lane_sqz_idle_i,        // squeeze done
    input  logic            [LANES-1:0] pad_ctrl_blk_final_i,   // last block
    input  logic            [LANES-1:0] pad_ctrl_idle_i,        // padding written
    input  logic            [LANES-1:0] seq_ctrl_idle_i,        // sequencer quiet
    input  logic            [LANES-1:0] key_ctrl_idle_i,        // key port quiet
    input  logic            [LANES-1:0] key_ctrl_rsp_valid_i,   // key answer
    input  hce_status_e     [LANES-1:0] key_ctrl_rsp_status_i,  // ... status
    input  hce_cts_pass_t   [LANES-1:0] cts_ctrl_pass_i,        // ... it
    input  logic            [LANES-1:0] cts_ctrl_done_i,        // one-leaf root sent
    input  logic            [LANES-1:0] cts_ctrl_idle_i,        // cts quiet
    input  logic            [LANES-1:0] ctx_lane_done_i,        // save/restore done
    input  hce_ctx_res_e                ctx_lane_res_i,         // ... result
    input  logic            [LANES-1:0] smp_ctrl_full_i,        // sampler full
    // State and transition terms
    output hce_lane_state_e [LANES-1:0] lane_state_o,           // state
    output hce_lane_flags_t [LANES-1:0] lane_flags_o,           // flags
    output logic            [LANES-1:0] rst_ok_o,               // restore done OK
    output logic            [LANES-1:0] key_ok_o,               // key answer OK
    output logic            [LANES-1:0] save_ok_o,              // save done OK
    output logic            [LANES-1:0] out_begin_o,            // enters its output
    output logic            [LANES-1:0] to_outer_o,             // to the outer pass
    output logic            [LANES-1:0] to_status_o,            // enters LS_STATUS
    output logic            [LANES-1:0] status_req_o,           // STATUS wanted
    output logic            [LANES-1:0] status_end_o            // leaves LS_STATUS
);

  hce_lane_state_e [LANES-1:0] ls_q;
  hce_lane_state_e [LANES-1:0] ls_d;
  logic [LANES-1:0] init_done_q;  // the pass's CORE_INIT is granted (or the lane is resident)
  logic [LANES-1:0] dirty_q;  // the job wrote the lane's halves: clear after a kill
  logic [LANES-1:0] rst_done_q;  // restore complete (or none needed)
  logic [LANES-1:0] need_permute_q;
  logic [LANES-1:0] kill_q;
  logic [LANES-1:0] saved_q;  // the job's context is saved: the job completes
  logic [LANES-1:0] key_wait_q;  // the key store's answer is due
  logic [LANES-1:0] done_q;  // one-leaf TREE: the chain and tree sequencer sent the root
  logic [LANES-1:0] bbp_q;  // the pass's block is the core's patched image (no padding)
  logic [LANES-1:0] bbfb_q;  // the pass's feedback stays in H for the next pass's patch
  logic [LANES-1:0] outer_q;  // HMAC: the lane starts the outer pass
  logic [LANES-1:0] tpair_q;  // the lane runs a paired tree (owner or partner)
  logic [LANES-1:0] partner_q;  // lane 1 of a paired tree: no status word of its own
  logic [LANES-1:0] res_bad_q;  // resident job on a kept context that does not match
  logic [LANES-1:0] cm_valid_q;  // the lane's kept context is valid
  logic [LANES-1:0] rst_ok;
  logic [LANES-1:0] part_end;
  logic [LANES-1:0] to_output;
  logic [LANES-1:0] key_ok;
  logic [LANES-1:0] save_ok;
  logic [LANES-1:0] out_begin;
  logic [LANES-1:0] to_outer;
  logic [LANES-1:0] status_req;
  logic [LANES-1:0] status_end;
  for (genvar l = 0; l < LANES; l++) begin : gen_out
    assign to_outer[l] = (ls_q[l] == LS_OUTPUT) && (ls_d[l] == LS_START);
    assign out_begin[l] = (ls_q[l] == LS_ABSORB) && (ls_d[l] == LS_OUTPUT);
    assign save_ok[l] = (ls_q[l] == LS_SAVE) && ctx_lane_done_i[l] &&
        (ctx_lane_res_i == CTX_RES_OK);
    assign to_status_o[l] = (ls_d[l] == LS_STATUS) && (ls_q[l] != LS_STATUS);
    assign lane_flags_o[l] = '{
            init_done: init_done_q[l],
            dirty: dirty_q[l],
            rst_done: rst_done_q[l],
            need_permute: need_permute_q[l],
            kill: kill_q[l],
            saved: saved_q[l],
            key_wait: key_wait_q[l],
            done: done_q[l],
            bbp: bbp_q[l],
            bbfb: bbfb_q[l],
            outer: outer_q[l],
            tpair: tpair_q[l],
            partner: partner_q[l],
            res_bad: res_bad_q[l],
            cm_valid: cm_valid_q[l]
        };
  end

  assign lane_state_o = ls_q;
  assign rst_ok_o     = rst_ok;
  assign key_ok_o     = key_ok;
  assign save_ok_o    = save_ok;
  assign out_begin_o  = out_begin;
  assign to_outer_o   = to_outer;
  assign status_req_o = status_req;
  assign status_end_o = status_end;

  for (genvar l = 0; l < LANES; l++) begin : gen_next
    assign rst_ok[l] = ctx_lane_done_i[l] && (ls_q[l] == LS_ABSORB) && !rst_done_q[l] &&
        (ctx_lane_res_i == CTX_RES_OK);
    // A non-final part has ended once its padding lane has written everything and its last
    // block was captured; the engine waits for the core to finish it.
    assign part_end[l] = job_part_i[l] && init_done_q[l] && rst_done_q[l] && pad_ctrl_idle_i[l] &&
        !lane_untaken_i[l];
    assign to_output[l] = job_sqz_i[l] && init_done_q[l] && rst_done_q[l];
    assign key_ok[l] = key_ctrl_rsp_valid_i[l] && (key_ctrl_rsp_status_i[l] == ST_OK);

    always_comb begin
      ls_d[l] = ls_q[l];
      case (ls_q[l])
        LS_START: begin
          // A MAC squeeze part frames nothing: it goes on once the key is held.
          if (job_sqz_i[l] ? (!key_wait_q[l] && !kill_q[l]) : start_gnt_i[l]) begin
            ls_d[l] = LS_ABSORB;
          end
        end
        LS_PASS: begin
          // A partner's passes are over: it clears its half and ends without a status word.
          if (pass_gnt_i[l]) begin
            ls_d[l] = LS_ABSORB;
          end else if (done_q[l]) begin
            ls_d[l] = (partner_q[l] && dirty_q[l]) ? LS_CLEAR : LS_STATUS;
          end
        end
        LS_ABSORB: begin
          if (to_output[l]) begin
            ls_d[l] = LS_OUTPUT;
          end else if (lane_blk_gnt_i[l] && (pad_ctrl_blk_final_i[l] || bbp_q[l]) &&
                       !job_part_i[l]) begin
            ls_d[l] = bbfb_q[l] ? LS_PASS : LS_OUTPUT;
          end else if (part_end[l]) begin
            ls_d[l] = LS_SAVE;
          end
        end
        LS_OUTPUT: begin
          if (lane_gnt_i[l] && lane_digest_i[l] && job_fb_pass_i[l]) begin
            ls_d[l] = job_pass_i[l] ? LS_PASS : LS_START;
          end else if (pos_final_gnt_i[l]) begin
            ls_d[l] = job_save_sqz_i[l] ? LS_SAVE : LS_CLEAR;
          end else if (smp_ctrl_full_i[l]) begin
            // SAMPLE: the chunks already issued drain into the sampler; the status waits.
            ls_d[l] = LS_CLEAR;
          end
        end
        LS_SAVE: begin
          if (ctx_lane_done_i[l] && (ctx_lane_res_i == CTX_RES_OK)) begin
            ls_d[l] = LS_STATUS;
          end
        end
        LS_CLEAR: begin
          if (lane_gnt_i[l]) begin
            ls_d[l] = LS_STATUS;
          end
        end
        LS_STATUS: begin
          if (status_end[l]) begin
            ls_d[l] = LS_IDLE;
          end
        end
        default: begin
          if (lane_accept_i[l]) begin
            ls_d[l] = !dec_supported_i ? LS_STATUS : dec_mac_i ? LS_START :
                dec_pass_i ? LS_PASS : LS_ABSORB;
          end
        end
      endcase
      // A kill skips the rest of the job; the halves are cleared if the job wrote them.
      if (kill_evt_i[l] && (ls_q[l] != LS_STATUS)) begin
        ls_d[l] = (dirty_q[l] || lane_gnt_i[l]) ? LS_CLEAR : LS_STATUS;
        if ((ls_q[l] == LS_CLEAR) && lane_gnt_i[l]) begin
          ls_d[l] = LS_STATUS;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ls_q[l]           <= LS_IDLE;
        init_done_q[l]    <= 1'b0;
        dirty_q[l]        <= 1'b0;
        rst_done_q[l]     <= 1'b0;
        need_permute_q[l] <= 1'b0;
        kill_q[l]         <= 1'b0;
        saved_q[l]        <= 1'b0;
        res_bad_q[l]      <= 1'b0;
        cm_valid_q[l]     <= 1'b0;
        key_wait_q[l]     <= 1'b0;
        done_q[l]         <= 1'b0;
        outer_q[l]        <= 1'b0;
        tpair_q[l]        <= 1'b0;
        partner_q[l]      <= 1'b0;
        bbp_q[l]          <= 1'b0;
        bbfb_q[l]         <= 1'b0;
      end else begin
        ls_q[l] <= ls_d[l];
        if (lane_accept_i[l]) begin
          init_done_q[l] <= job_resident_i;
          dirty_q[l] <= job_resident_i;
          rst_done_q[l] <= !dec_cont_i || job_resident_i;
          kill_q[l] <= 1'b0;
          saved_q[l] <= 1'b0;
          key_wait_q[l] <= dec_supported_i && dec_mac_i;
          done_q[l] <= 1'b0;
          outer_q[l] <= 1'b0;
          tpair_q[l] <= dec_supported_i && dec_tree_pair_i;
          partner_q[l] <= dec_supported_i && dec_tree_pair_i && (l != 0);
          bbp_q[l] <= 1'b0;
          bbfb_q[l] <= 1'b0;
          res_bad_q[l] <= job_resident_i && !(cm_valid_q[l] && cm_match_i[l]);
        end else begin
          if (kill_evt_i[l]) begin
            kill_q[l] <= 1'b1;
          end
          if ((ls_q[l] == LS_ABSORB) && lane_gnt_i[l]) begin
            init_done_q[l] <= 1'b1;
            dirty_q[l]     <= 1'b1;
          end
          if (rst_ok[l]) begin
            rst_done_q[l] <= 1'b1;
          end
          if (kill_evt_i[l]) begin
            res_bad_q[l] <= 1'b0;
          end else if (key_ok[l] && cm_key_bad_i[l]) begin
            res_bad_q[l] <= 1'b1;
          end
          if (key_ctrl_rsp_valid_i[l]) begin
            key_wait_q[l] <= 1'b0;
          end
          if ((ls_q[l] == LS_PASS) && cts_ctrl_done_i[l]) begin
            done_q[l] <= 1'b1;
          end
          // Each pass starts with its own CORE_INIT (and restore when asked).
          if (pass_gnt_i[l]) begin
            bbp_q[l]       <= cts_ctrl_pass_i[l].bb_patch;
            bbfb_q[l]      <= cts_ctrl_pass_i[l].bb_fb;
            init_done_q[l] <= 1'b0;
            rst_done_q[l]  <= (pass_eff_i[l].init != PASS_INIT_RESTORE);
          end
          // The HMAC outer pass starts from the initial value.
          if (to_outer[l]) begin
            init_done_q[l] <= 1'b0;
            rst_done_q[l]  <= 1'b1;
            outer_q[l]     <= 1'b1;
          end else if (start_gnt_i[l]) begin
            outer_q[l] <= 1'b0;
          end
          if (save_ok[l]) begin
            saved_q[l] <= 1'b1;
          end
        end
        // The kept context is valid from a save until a job that uses any half it holds is
        // accepted: the lane's own next job, a 64-bit or Keccak job on either lane, and for a
        // kept 64-bit or Keccak context (both halves) also a SHA-224/256 job on the other lane.
        if (save_ok[l]) begin
          cm_valid_q[l] <= 1'b1;
        end else if (lane_accept_i[l] || (job_accept_i && (!dec_pairs_i || cm_wide_i[l]))) begin
          cm_valid_q[l] <= 1'b0;
        end
        // Output chunks: PERMUTE before every chunk after the first; a squeeze part whose
        // saved block is used up (sqz_pos = rate) permutes first.
        if (out_begin[l]) begin
          need_permute_q[l] <= job_sqz_i[l] && pos_used_i[l];
        end else if ((ls_q[l] == LS_OUTPUT) && lane_gnt_i[l]) begin
          need_permute_q[l] <= lane_digest_i[l] && pos_more_i[l];
        end
      end
    end

    // A partner sends no status word: it leaves once its squeeze commands are out (the owner
    // waits for the tree sequencer).
    assign status_req[l] = (ls_q[l] == LS_STATUS) && !partner_q[l] && lane_sqz_idle_i[l] &&
        seq_ctrl_idle_i[l] && key_ctrl_idle_i[l] && (!job_cts_i[l] || cts_ctrl_idle_i[l]);
    assign status_end[l] = status_gnt_i[l] ||
        (partner_q[l] && (ls_q[l] == LS_STATUS) && lane_sqz_idle_i[l]);
  end

endmodule
