// hce_cluster_ctrl: lane control of one core cluster (two lanes).
// Function : accepts jobs per lane (SHA-224/256 on either lane, two in lockstep; every other
//            algorithm on lane 0 with both lanes idle), starts the sequencer and the padding
//            unit, and runs each lane's job through its states: absorb (CORE_INIT, restore of a
//            session context, blocks), output (per chunk a DIGEST with its squeeze command,
//            CORE_PERMUTE between XOF chunks; a squeeze part starts at the saved position),
//            save (non-final parts, XOF squeeze state), clear, status. Core and squeeze
//            commands go through hce_cluster_issue, saves and restores through
//            hce_cluster_ctx, STATUS words (with the parity-retry rule) through
//            hce_cluster_status. Abort, poison, state-bank parity and restore failures end
//            only their lane's job.
// Latency  : a job starts the sequencer and padding unit in its accept cycle; a kill acts one
//            cycle after its event; each lane's status word leaves from its own register;
//            par_evt_o is registered, two cycles after the STATUS load.
// Handshake: valid/ready on the job and the per-lane status; lane requests to the issue unit
//            and the save/restore engine are levels held until granted or done.
module hce_cluster_ctrl
  import hce_pkg::*;
  import hce_cluster_pkg::*;
(
    input logic clk_i,  // eclk
    input logic rst_ni,  // active low
    // Jobs from the dispatcher
    input logic job_valid_i,  // offered
    output logic job_ready_o,  // taken
    input hce_core_job_t job_i,  // job
    output logic [LANES-1:0] lane_busy_o,  // has a job
    output logic [LANES-1:0] lane_sha256_o,  // SHA-224/256
    input logic [LANES-1:0] abort_i,  // ABORTED
    // Sequencer
    output logic [LANES-1:0] ctrl_seq_start_o,  // lane starts
    output hce_seq_job_t ctrl_seq_job_o,  // segments
    output logic [LANES-1:0] ctrl_seq_kill_o,  // stop, drain
    input logic [LANES-1:0] seq_ctrl_idle_i,  // lane quiet
    input logic [LANES-1:0] seq_ctrl_poison_i,  // poisoned
    input logic [LANES-1:0] seq_ctrl_bus_err_i,  // ... bus
    // Padding unit
    output logic [LANES-1:0] ctrl_pad_start_o,  // lane starts
    output hce_pad_job_t ctrl_pad_job_o,  // framing
    output logic [LANES-1:0] ctrl_pad_flush_o,  // drop job
    input logic [LANES-1:0] pad_ctrl_blk_final_i,  // last block
    input logic [LANES-1:0] pad_ctrl_idle_i,  // all written
    // Issue unit
    output logic [LANES-1:0] lane_req_o,  // command
    output hce_core_cmd_t [LANES-1:0] lane_cmd_o,  // ... it
    output logic [LANES-1:0] lane_digest_o,  // ... DIGEST
    output hce_sqz_cmd_t [LANES-1:0] lane_sqz_cmd_o,  // ... squeeze
    input logic [LANES-1:0] lane_gnt_i,  // granted
    output logic [LANES-1:0] lane_absorbing_o,  // takes blocks
    output hce_alg_e [LANES-1:0] lane_alg_o,  // algorithm
    output logic [LANES-1:0] lane_drop_o,  // killed
    input logic [LANES-1:0] lane_blk_gnt_i,  // in a block
    input logic [LANES-1:0] lane_untaken_i,  // not captured
    input logic [LANES-1:0] lane_sqz_idle_i,  // squeeze done
    output logic [LANES-1:0] lane_pad_wait_o,  // hold padding
    // Save/restore engine
    output logic [LANES-1:0] lane_save_req_o,  // save
    output logic [LANES-1:0] lane_rst_req_o,  // restore
    output hce_ctx_lane_req_t [LANES-1:0] lane_ctx_o,  // its fields
    output logic [LANES-1:0] lane_kill_o,  // killed
    input logic [LANES-1:0] ctx_lane_done_i,  // finished
    input hce_ctx_res_e ctx_lane_res_i,  // ... result
    input hce_ctx_meta_t ctx_lane_meta_i,  // ... meta
    input logic [LANES-1:0] ctx_lane_lock_i,  // save locked
    // Core parity reports and the parity event
    output logic [LANES-1:0] ctrl_core_abort_o,  // drop update
    input logic [LANES-1:0] core_ctrl_par_err_i,  // parity error
    input logic [LANES-1:0][1:0] core_ctrl_par_grp_i,  // ... halves
    input logic [LANES-1:0][STATE_IDX_W-1:0] core_ctrl_par_lane_i,  // ... bank lane
    input logic [LANES-1:0] core_ctrl_par_multi_i,  // ... multi
    output hce_ecc_evt_t par_evt_o,  // parity event
    // Status words to the output mux, one register per lane
    output logic [LANES-1:0] ctrl_out_status_valid_o,  // offered
    input logic [LANES-1:0] out_ctrl_status_ready_i,  // taken
    output hce_out_word_t [LANES-1:0] ctrl_out_status_o  // words
);

  typedef enum logic [2:0] {
    LS_IDLE   = 3'd0,
    LS_ABSORB = 3'd1,  // INIT, restore, then blocks until the final (or the part's last) one
    LS_OUTPUT = 3'd2,  // DIGEST / PERMUTE per output chunk
    LS_SAVE   = 3'd3,  // save of the session context
    LS_CLEAR  = 3'd4,  // CORE_CLEAR of the lane
    LS_STATUS = 3'd5   // wait for the squeeze and the sequencer, then the status word
  } hce_lane_state_e;

  // Lane state
  hce_lane_state_e [LANES-1:0] ls_q;
  hce_lane_state_e [LANES-1:0] ls_d;
  logic [LANES-1:0] init_done_q;
  logic [LANES-1:0] rst_done_q;  // restore complete (or none needed)
  logic [LANES-1:0] need_permute_q;
  logic [LANES-1:0] kill_q;
  logic [LANES-1:0] saved_q;  // the job's context is saved: the job completes
  hce_status_e [LANES-1:0] status_q;
  logic [LANES-1:0][15:0] detail_q;

  // Job fields (datapath, loaded on accept)
  logic [LANES-1:0][JOB_ID_W-1:0] job_id_q;
  hce_alg_e [LANES-1:0] alg_q;
  hce_op_e [LANES-1:0] op_q;
  logic [LANES-1:0][CTX_SLOT_W-1:0] slot_q;
  logic [LANES-1:0] retry_q;
  logic [LANES-1:0] part_q;  // non-final part: save the absorb state
  logic [LANES-1:0] sqz_job_q;  // squeeze part: restore a squeeze-phase context
  logic [LANES-1:0] save_sqz_q;  // save the squeeze state after the output
  logic [LANES-1:0] plain_q;  // cSHAKE with empty N and S
  logic [LANES-1:0][LEN_W-1:0] out_rem_q;
  logic [LANES-1:0][7:0] rate_q;
  logic [LANES-1:0][7:0] skip_q;  // bytes of the current block already output
  logic [LANES-1:0][7:0] avail_q;  // rate - skip
  logic [LANES-1:0][7:0] pos_q;  // squeeze position after the last DIGEST
  logic [LANES-1:0] rem_more;
  logic [LANES-1:0][LEN_W-1:0] rem_after;
  logic [LANES-1:0][7:0] chunk_bytes;

  // Kept context of a lane (residency)
  logic [LANES-1:0] cm_valid_q;
  hce_alg_e [LANES-1:0] cm_alg_q;
  hce_op_e [LANES-1:0] cm_op_q;
  logic [LANES-1:0] cm_sqz_q;
  logic [LANES-1:0][7:0] cm_pos_q;
  logic [LANES-1:0] cm_plain_q;
  logic [LANES-1:0][CTX_SLOT_W-1:0] cm_slot_q;  // slot the kept context was saved to
  logic [LANES-1:0] cm_wide;  // kept context uses both halves (64-bit SHA-2 or Keccak)
  logic [LANES-1:0] res_bad_q;  // resident job on a kept context that does not match

  // Accept
  logic job_sha256;
  logic job_lane;
  logic job_other;
  logic job_supported;
  logic job_is_cshake;
  logic job_sqz;
  logic job_part;
  logic job_cont;  // continues a saved context (restore or resident)
  logic job_resident;
  logic job_plain;
  logic [16:0] job_aux_len;
  logic [LEN_W-1:0] job_digest_len;
  logic [LEN_W-1:0] job_out_len;
  logic job_xof;
  logic job_accept;
  logic [LANES-1:0] lane_accept;

  // Kill
  logic [LANES-1:0] abort_q;
  logic [LANES-1:0] poison_q;
  logic [LANES-1:0] bus_err_q;
  logic [LANES-1:0] par_err_q;
  logic [LANES-1:0][1:0] par_grp_q;
  logic [LANES-1:0][STATE_IDX_W-1:0] par_lane_in_q;
  logic [LANES-1:0] par_multi_q;
  logic [LANES-1:0] ctx_err;
  logic [LANES-1:0] kill_evt;
  hce_status_e [LANES-1:0] kill_status;
  logic [LANES-1:0][15:0] kill_detail;


  // Status
  logic [LANES-1:0] status_req;
  logic [LANES-1:0] status_gnt;

  function automatic logic [LANES-1:0] lane_mask_of(hce_alg_e alg, int unsigned lane);
    return alg_is_sha256_family(alg) ? (LANES'(1) << lane) : LANES'(1);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Accept: lane rules of the interface; unsupported jobs get a status only
  // -----------------------------------------------------------------------------------------
  assign job_sha256 = alg_is_sha256_family(job_i.alg);
  assign job_lane = job_sha256 ? job_i.lane : 1'b0;
  assign job_other = !job_lane;
  assign job_is_cshake = (job_i.alg == ALG_CSHAKE128) || (job_i.alg == ALG_CSHAKE256);
  assign job_supported = (job_i.op == OP_HASH) && alg_valid(job_i.alg) && !job_i.flags.xof;
  // Session part: squeeze wins; first + last is a one-shot job (no context).
  assign job_sqz = job_i.flags.squeeze;
  assign job_part = !job_sqz && !job_i.flags.last;
  assign job_cont = job_sqz || !job_i.flags.first;
  assign job_resident = job_cont && job_i.ctx_resident;
  // The N || S prefix belongs to the first part only.
  assign job_aux_len = (job_is_cshake && !job_cont) ?
      (17'(job_i.aux_len0) + 17'(job_i.aux_len1)) : '0;
  assign job_plain = job_is_cshake && (job_aux_len == '0);

  // Output length: 0 (never sent by the dispatcher) reads as the default; fixed-output modes
  // never output more than their digest.
  assign job_digest_len = LEN_W'(alg_digest_bytes(job_i.alg));
  assign job_xof = alg_is_xof(job_i.alg);
  assign job_out_len = ((job_i.out_len == '0) || (!job_xof && (job_i.out_len > job_digest_len))) ?
      job_digest_len : job_i.out_len;

  assign job_ready_o = (ls_q[job_lane] == LS_IDLE) &&
      ((ls_q[job_other] == LS_IDLE) || (job_sha256 && lane_sha256_o[job_other]));
  assign job_accept = job_valid_i && job_ready_o;
  assign lane_accept = job_accept ? (LANES'(1) << job_lane) : '0;

  // A squeeze part reads no data and frames nothing.
  assign ctrl_seq_start_o = (job_supported && !job_sqz) ? lane_accept : '0;
  assign ctrl_pad_start_o = (job_supported && !job_sqz) ? lane_accept : '0;

  always_comb begin
    ctrl_seq_job_o          = '0;
    ctrl_seq_job_o.job_id   = job_i.job_id;
    ctrl_seq_job_o.aux_addr = job_i.aux_addr;
    ctrl_seq_job_o.aux_len  = job_aux_len;
    ctrl_seq_job_o.src_addr = job_i.src_addr;
    ctrl_seq_job_o.src_len  = job_i.src_len;
  end

  always_comb begin
    ctrl_pad_job_o              = '0;
    ctrl_pad_job_o.alg          = job_i.alg;
    ctrl_pad_job_o.xof_plain    = job_plain;
    ctrl_pad_job_o.src_empty    = (job_i.src_len == '0);
    ctrl_pad_job_o.resume       = job_cont;
    ctrl_pad_job_o.part         = job_part;
    ctrl_pad_job_o.pfx.enable   = job_is_cshake && (job_aux_len != '0);
    ctrl_pad_job_o.pfx.enc_rate = 1'b1;
    ctrl_pad_job_o.pfx.enc0     = 1'b1;
    ctrl_pad_job_o.pfx.enc1     = 1'b1;
    ctrl_pad_job_o.pfx.len0     = job_i.aux_len0;
    ctrl_pad_job_o.pfx.len1     = job_i.aux_len1;
    ctrl_pad_job_o.pfx.src      = PFX_SRC_AUX;
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_lane_out
    assign lane_busy_o[l]   = (ls_q[l] != LS_IDLE);
    assign lane_sha256_o[l] = (ls_q[l] != LS_IDLE) && alg_is_sha256_family(alg_q[l]);
  end

  // -----------------------------------------------------------------------------------------
  // Kill events: abort, poison, parity, restore failure (the first one sets the status)
  // -----------------------------------------------------------------------------------------
  // Kill inputs are registered: they fan out to the sequencer, padding unit and core. A
  // poisoned beat is never forwarded, so the job cannot finish in the cycle this costs. An
  // abort in the cycle a lane accepts a job ends that job: the lane had no other job left
  // (lane_busy_o was low).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q       <= '0;
      poison_q      <= '0;
      bus_err_q     <= '0;
      par_err_q     <= '0;
      par_grp_q     <= '0;
      par_lane_in_q <= '0;
      par_multi_q   <= '0;
    end else begin
      abort_q       <= abort_i;
      poison_q      <= seq_ctrl_poison_i;
      bus_err_q     <= seq_ctrl_bus_err_i;
      par_err_q     <= core_ctrl_par_err_i;
      par_grp_q     <= core_ctrl_par_grp_i;
      par_lane_in_q <= core_ctrl_par_lane_i;
      par_multi_q   <= core_ctrl_par_multi_i;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : gen_kill
    // A restore that failed, or a resident job whose kept context does not match.
    assign ctx_err[l] = (ls_q[l] == LS_ABSORB) && (res_bad_q[l] || (ctx_lane_done_i[l] &&
        !rst_done_q[l] && (ctx_lane_res_i != CTX_RES_OK)));

    // An event ends the job until its STATUS word is loaded; after the job's last DATA word it
    // only changes the status. One registered in the cycle the STATUS word is loaded comes too
    // late. A save past its first write is not stopped (the slot would hold two contexts), and
    // a saved job completes. The term has no input from the output channel, so out_ready_i
    // never reaches the padding unit, the sequencer or the core through a kill.
    assign kill_evt[l] = !kill_q[l] && (ls_q[l] != LS_IDLE) && !saved_q[l] &&
        !ctx_lane_lock_i[l] && (abort_q[l] || poison_q[l] || par_err_q[l] || ctx_err[l]);

    always_comb begin
      kill_status[l] = ST_ABORTED;
      kill_detail[l] = '0;
      if (par_err_q[l]) begin
        kill_status[l] = ST_STATE_PARITY;  // ST_RETRY or ST_STATE_PARITY at the status load
      end else if (ctx_err[l]) begin
        kill_status[l] = (!res_bad_q[l] && (ctx_lane_res_i == CTX_RES_ECC)) ? ST_CTX_ECC :
            ST_CTX_INVALID;
        kill_detail[l] = 16'(slot_q[l]);
      end else if (poison_q[l]) begin
        kill_status[l] = bus_err_q[l] ? ST_DATA_BUS : ST_DATA_ECC;
      end
    end
  end

  assign ctrl_seq_kill_o   = kill_evt;
  assign ctrl_pad_flush_o  = kill_evt;
  assign ctrl_core_abort_o = kill_evt;
  assign lane_drop_o       = kill_q | kill_evt;
  assign lane_kill_o       = kill_q | kill_evt;

  // -----------------------------------------------------------------------------------------
  // Status words, parity-retry rule and parity event
  // -----------------------------------------------------------------------------------------
  hce_cluster_status u_status (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lane_accept_i          (lane_accept),
      .lane_busy_i            (lane_busy_o),
      .lane_retry_i           (retry_q),
      .lane_job_id_i          (job_id_q),
      .lane_status_i          (status_q),
      .lane_detail_i          (detail_q),
      .lane_status_req_i      (status_req),
      .lane_status_gnt_o      (status_gnt),
      .par_err_i              (par_err_q),
      .par_grp_i              (par_grp_q),
      .par_lane_i             (par_lane_in_q),
      .par_multi_i            (par_multi_q),
      .par_evt_o              (par_evt_o),
      .ctrl_out_status_valid_o(ctrl_out_status_valid_o),
      .out_ctrl_status_ready_i(out_ctrl_status_ready_i),
      .ctrl_out_status_o      (ctrl_out_status_o)
  );

  // -----------------------------------------------------------------------------------------
  // Core commands, squeeze commands and context requests of each lane
  // -----------------------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : gen_req
    always_comb begin
      lane_req_o[l]           = 1'b0;
      lane_digest_o[l]        = 1'b0;
      lane_cmd_o[l]           = '0;
      lane_cmd_o[l].alg       = alg_q[l];
      lane_cmd_o[l].lane_mask = lane_mask_of(alg_q[l], l);
      case (ls_q[l])
        LS_ABSORB: begin
          lane_req_o[l]    = !init_done_q[l] && !kill_q[l];
          lane_cmd_o[l].op = CORE_INIT;
        end
        LS_OUTPUT: begin
          lane_req_o[l] = !kill_q[l];
          if (need_permute_q[l]) begin
            lane_cmd_o[l].op = CORE_PERMUTE;
          end else begin
            lane_digest_o[l] = 1'b1;
            lane_cmd_o[l].op = CORE_DIGEST;
          end
        end
        LS_CLEAR: begin
          // The core zeroes only the halves in the mask: a 64-bit or Keccak job owns both,
          // a SHA-224/256 job its own, so the other lane's job is not touched.
          lane_req_o[l]    = 1'b1;
          lane_cmd_o[l].op = CORE_CLEAR;
          if (!alg_is_sha256_family(alg_q[l])) begin
            lane_cmd_o[l].lane_mask = '1;
          end
        end
        default: ;
      endcase
    end

    // Squeeze command of a DIGEST: one chunk of at most the rest of the current block.
    assign rem_more[l]    = (out_rem_q[l] > LEN_W'(avail_q[l]));
    assign rem_after[l]   = out_rem_q[l] - LEN_W'(avail_q[l]);
    assign chunk_bytes[l] = rem_more[l] ? avail_q[l] : out_rem_q[l][7:0];

    always_comb begin
      lane_sqz_cmd_o[l]        = '0;
      lane_sqz_cmd_o[l].job_id = job_id_q[l];
      lane_sqz_cmd_o[l].lane   = LANE_ID_W'(l);
      lane_sqz_cmd_o[l].alg    = alg_q[l];
      lane_sqz_cmd_o[l].skip   = skip_q[l];
      lane_sqz_cmd_o[l].nbytes = chunk_bytes[l];
      lane_sqz_cmd_o[l].last   = !rem_more[l];
    end

    assign lane_absorbing_o[l] = (ls_q[l] == LS_ABSORB) && init_done_q[l] && rst_done_q[l] &&
        !kill_q[l] && !sqz_job_q[l];
    assign lane_alg_o[l] = alg_q[l];
    assign lane_pad_wait_o[l] = (ls_q[l] == LS_ABSORB) && !rst_done_q[l];
    assign lane_rst_req_o[l] = (ls_q[l] == LS_ABSORB) && init_done_q[l] && !rst_done_q[l] &&
        !kill_q[l] && !res_bad_q[l];
    // A squeeze-phase save waits until the output of the part has drained, so an abort
    // during the output still ends the job (and the save's first write comes after the last
    // DATA word).
    assign lane_save_req_o[l] = (ls_q[l] == LS_SAVE) && !kill_q[l] && lane_sqz_idle_i[l];

    always_comb begin
      lane_ctx_o[l]         = '0;
      lane_ctx_o[l].slot    = slot_q[l];
      lane_ctx_o[l].alg     = alg_q[l];
      lane_ctx_o[l].op      = op_q[l];
      lane_ctx_o[l].sqz     = (ls_q[l] == LS_SAVE) ? save_sqz_q[l] : sqz_job_q[l];
      lane_ctx_o[l].sqz_pos = pos_q[l];
      lane_ctx_o[l].plain   = plain_q[l];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Lane state transitions
  // -----------------------------------------------------------------------------------------
  logic [LANES-1:0] rst_ok;
  logic [LANES-1:0] part_end;
  logic [LANES-1:0] to_output;

  for (genvar l = 0; l < LANES; l++) begin : gen_next
    assign rst_ok[l] = ctx_lane_done_i[l] && (ls_q[l] == LS_ABSORB) && !rst_done_q[l] &&
        (ctx_lane_res_i == CTX_RES_OK);
    // A non-final part has ended once its padding lane has written everything and its last
    // block was captured; the engine waits for the core to finish it.
    assign part_end[l] = part_q[l] && init_done_q[l] && rst_done_q[l] && pad_ctrl_idle_i[l] &&
        !lane_untaken_i[l];
    assign to_output[l] = sqz_job_q[l] && init_done_q[l] && rst_done_q[l];

    always_comb begin
      ls_d[l] = ls_q[l];
      case (ls_q[l])
        LS_ABSORB: begin
          if (to_output[l]) begin
            ls_d[l] = LS_OUTPUT;
          end else if (lane_blk_gnt_i[l] && pad_ctrl_blk_final_i[l] && !part_q[l]) begin
            ls_d[l] = LS_OUTPUT;
          end else if (part_end[l]) begin
            ls_d[l] = LS_SAVE;
          end
        end
        LS_OUTPUT: begin
          if (lane_gnt_i[l] && lane_digest_o[l] && !rem_more[l]) begin
            ls_d[l] = save_sqz_q[l] ? LS_SAVE : LS_CLEAR;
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
          if (status_gnt[l]) begin
            ls_d[l] = LS_IDLE;
          end
        end
        default: begin
          if (lane_accept[l]) begin
            ls_d[l] = job_supported ? LS_ABSORB : LS_STATUS;
          end
        end
      endcase
      // A kill skips the rest of the job; the halves are cleared if the lane was initialized.
      if (kill_evt[l] && (ls_q[l] != LS_STATUS)) begin
        ls_d[l] = (init_done_q[l] || lane_gnt_i[l]) ? LS_CLEAR : LS_STATUS;
        if ((ls_q[l] == LS_CLEAR) && lane_gnt_i[l]) begin
          ls_d[l] = LS_STATUS;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ls_q[l]           <= LS_IDLE;
        init_done_q[l]    <= 1'b0;
        rst_done_q[l]     <= 1'b0;
        need_permute_q[l] <= 1'b0;
        kill_q[l]         <= 1'b0;
        saved_q[l]        <= 1'b0;
        res_bad_q[l]      <= 1'b0;
        cm_valid_q[l]     <= 1'b0;
      end else begin
        ls_q[l] <= ls_d[l];
        if (lane_accept[l]) begin
          init_done_q[l] <= job_resident;
          rst_done_q[l] <= !job_cont || job_resident;
          kill_q[l] <= 1'b0;
          saved_q[l] <= 1'b0;
          // A resident job continues the context kept by the lane; it must match, slot
          // included (a resident job naming another slot would continue the wrong session).
          res_bad_q[l]   <= job_resident && !(cm_valid_q[l] && (cm_alg_q[l] == job_i.alg) &&
              (cm_op_q[l] == job_i.op) && (cm_sqz_q[l] == job_sqz) &&
              (cm_slot_q[l] == job_i.ctx_slot[CTX_SLOT_W-1:0]));
        end else begin
          if (kill_evt[l]) begin
            kill_q[l] <= 1'b1;
          end
          if ((ls_q[l] == LS_ABSORB) && lane_gnt_i[l]) begin
            init_done_q[l] <= 1'b1;
          end
          if (rst_ok[l]) begin
            rst_done_q[l] <= 1'b1;
          end
          if (kill_evt[l]) begin
            res_bad_q[l] <= 1'b0;
          end
          if ((ls_q[l] == LS_SAVE) && ctx_lane_done_i[l] && (ctx_lane_res_i == CTX_RES_OK)) begin
            saved_q[l] <= 1'b1;
          end
        end
        // The kept context is valid from a save until a job that uses any half it holds is
        // accepted: the lane's own next job, a 64-bit or Keccak job on either lane, and for a
        // kept 64-bit or Keccak context (both halves) also a SHA-224/256 job on the other lane.
        if ((ls_q[l] == LS_SAVE) && ctx_lane_done_i[l] && (ctx_lane_res_i == CTX_RES_OK)) begin
          cm_valid_q[l] <= 1'b1;
        end else if (lane_accept[l] || (job_accept && (!job_sha256 || cm_wide[l]))) begin
          cm_valid_q[l] <= 1'b0;
        end
        // Output chunks: PERMUTE before every chunk after the first; a squeeze part whose
        // saved block is used up (sqz_pos = rate) permutes first.
        if ((ls_q[l] == LS_ABSORB) && (ls_d[l] == LS_OUTPUT)) begin
          need_permute_q[l] <= sqz_job_q[l] && (skip_q[l] == rate_q[l]);
        end else if ((ls_q[l] == LS_OUTPUT) && lane_gnt_i[l]) begin
          need_permute_q[l] <= lane_digest_o[l] && rem_more[l];
        end
      end
    end

    assign status_req[l] = (ls_q[l] == LS_STATUS) && lane_sqz_idle_i[l] && seq_ctrl_idle_i[l];
  end

  // Job fields, the output position and the status of each lane.
  for (genvar l = 0; l < LANES; l++) begin : gen_job
    always_ff @(posedge clk_i) begin
      if (lane_accept[l]) begin
        job_id_q[l]   <= job_i.job_id;
        alg_q[l]      <= job_i.alg;
        op_q[l]       <= job_i.op;
        slot_q[l]     <= job_i.ctx_slot[CTX_SLOT_W-1:0];
        retry_q[l]    <= job_i.retry;
        part_q[l]     <= job_part;
        sqz_job_q[l]  <= job_sqz;
        save_sqz_q[l] <= job_xof && job_cont && (job_sqz || job_i.flags.last);
        plain_q[l]    <= job_resident ? cm_plain_q[l] : job_plain;
        rate_q[l]     <= alg_block_bytes(job_i.alg);
        avail_q[l]    <= alg_block_bytes(job_i.alg);
        skip_q[l]     <= job_resident ? cm_pos_q[l] : 8'd0;
        pos_q[l]      <= '0;
        out_rem_q[l]  <= job_out_len;
        status_q[l]   <= job_supported ? ST_OK : ST_UNSUPPORTED;
        detail_q[l]   <= '0;
      end else begin
        if (rst_ok[l]) begin
          plain_q[l] <= ctx_lane_meta_i.flags[1];
          skip_q[l]  <= ctx_lane_meta_i.sqz_pos;
        end
        // Entering the output of a squeeze part: the rest of the saved block, or (used up)
        // a whole block after the permutation.
        if ((ls_q[l] == LS_ABSORB) && (ls_d[l] == LS_OUTPUT) && sqz_job_q[l]) begin
          if (skip_q[l] == rate_q[l]) begin
            skip_q[l] <= '0;
          end else begin
            avail_q[l] <= rate_q[l] - skip_q[l];
          end
        end
        if (lane_gnt_i[l] && lane_digest_o[l] && (ls_q[l] == LS_OUTPUT)) begin
          out_rem_q[l] <= rem_after[l];
          pos_q[l]     <= skip_q[l] + chunk_bytes[l];
          skip_q[l]    <= '0;
          avail_q[l]   <= rate_q[l];
        end
        if (kill_evt[l]) begin
          status_q[l] <= kill_status[l];
          detail_q[l] <= kill_detail[l];
        end
      end
    end

    // Kept context: metadata of the last save (or restore) of the lane.
    always_ff @(posedge clk_i) begin
      if ((ls_q[l] == LS_SAVE) && ctx_lane_done_i[l] && (ctx_lane_res_i == CTX_RES_OK)) begin
        cm_alg_q[l]   <= alg_q[l];
        cm_op_q[l]    <= op_q[l];
        cm_sqz_q[l]   <= save_sqz_q[l];
        cm_pos_q[l]   <= pos_q[l];
        cm_plain_q[l] <= plain_q[l];
        cm_slot_q[l]  <= slot_q[l];
      end
    end

    assign cm_wide[l] = !alg_is_sha256_family(cm_alg_q[l]);
  end

endmodule
