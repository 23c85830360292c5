`verilator_config
// Top-level tests: only the ports of hce_top are read and driven through VPI. Making them alone
// public (instead of --public-flat-rw on every signal) keeps Verilator's optimizations on the
// rest of the design.
public_flat_rw -module "hce_top" -var "*"
// Engine-side probes of the lane-occupancy monitor (hce_lane_monitor.py), read only: the job
// FIFO head and its handshake, the core-job offers and their handshakes, each cluster's
// lane_busy_o, the clusters' output words and handshakes (test_vfy_poison), the output FIFO
// input (STATUS words), and each cluster's core-command channel
// (CORE_BLOCK commands and their lane mask). The monitor never drives them.
public_flat_rd -module "hce_eng_top" -var "cmd_valid_i"
public_flat_rd -module "hce_eng_top" -var "cmd_ready_o"
public_flat_rd -module "hce_eng_top" -var "cmd_i"
public_flat_rd -module "hce_eng_top" -var "out_valid_o"
public_flat_rd -module "hce_eng_top" -var "out_ready_i"
public_flat_rd -module "hce_eng_top" -var "out_o"
public_flat_rd -module "hce_eng_top" -var "disp_cl_job_valid"
public_flat_rd -module "hce_eng_top" -var "cl_disp_job_ready"
public_flat_rd -module "hce_eng_top" -var "disp_cl_job"
public_flat_rd -module "hce_eng_top" -var "cl_disp_lane_busy"
public_flat_rd -module "hce_eng_top" -var "cl_arb_out_valid"
public_flat_rd -module "hce_eng_top" -var "arb_cl_out_ready"
public_flat_rd -module "hce_eng_top" -var "cl_arb_out"
public_flat_rd -module "hce_cluster" -var "ctrl_core_cmd_valid"
public_flat_rd -module "hce_cluster" -var "core_ctrl_cmd_ready"
public_flat_rd -module "hce_cluster" -var "ctrl_core_cmd"
// Key hygiene probes of test_key_hygiene, read only: every register that carries key bytes on
// their way from the CSR block or the sideband port to the padding unit (staging register,
// sideband input register, key-load FIFO storage, parked-load register, beat FIFOs, the
// cluster's beat buffer).
public_flat_rd -module "hce_csr_regs" -var "key_data_q"
public_flat_rd -module "hce_key_load_arb" -var "sb_reg_q"
public_flat_rd -module "hce_async_fifo" -var "mem_q"
public_flat_rd -module "hce_key_load" -var "park_key_q"
public_flat_rd -module "hce_key_beat_fifo" -var "mem_q"
public_flat_rd -module "hce_cluster_key" -var "bh_q"
public_flat_rd -module "hce_cluster_key" -var "bs_q"
// Context-store probes of test_ctx_early, read only: the sweep after reset and the slot valid
// bits.
public_flat_rd -module "hce_ctx_sweep" -var "done_q"
public_flat_rd -module "hce_ctx_store" -var "slot_valid_o"
// Context-store request ports of the clusters (hce_midstate.HceCtxReadMonitor: READs and
// restores per core), read only.
public_flat_rd -module "hce_eng_top" -var "cl_ctx_req_valid"
public_flat_rd -module "hce_eng_top" -var "cl_ctx_req_ready"
public_flat_rd -module "hce_eng_top" -var "cl_ctx_req"
// CHAIN job-head trace probes (hce_chain_trace.py, test_chain_shake_perf and
// test_chain_perf_var), read only: each cluster's read commands and beats, pass takes, template
// and message words to the padding unit, padding starts and block-ready, the save/restore
// engine's lane requests and done pulses (inside the cluster controller, hce_cluster_lanes).
public_flat_rd -module "hce_cluster" -var "rd_cmd_valid_o"
public_flat_rd -module "hce_cluster" -var "rd_cmd_ready_i"
public_flat_rd -module "hce_cluster" -var "rd_valid_i"
public_flat_rd -module "hce_cluster" -var "rd_ready_o"
public_flat_rd -module "hce_cluster" -var "cts_ctrl_pass_valid"
public_flat_rd -module "hce_cluster" -var "ctrl_cts_pass_ready"
public_flat_rd -module "hce_cluster" -var "cts_pad_valid"
public_flat_rd -module "hce_cluster" -var "cts_pad_ready"
public_flat_rd -module "hce_cluster" -var "ctrl_pad_start"
public_flat_rd -module "hce_cluster" -var "pad_ctrl_blk_ready"
public_flat_rd -module "hce_cluster_lanes" -var "lane_rst_req"
public_flat_rd -module "hce_cluster_lanes" -var "ctx_lane_done"
public_flat_rd -module "hce_cluster" -var "ctx_req_valid_o"
public_flat_rd -module "hce_cluster" -var "ctx_req_ready_i"
public_flat_rd -module "hce_cluster" -var "job_valid_i"
public_flat_rd -module "hce_cluster" -var "job_ready_o"
// Node-stack probes of test_tree_pair_lane_ecc, read only: the stack RAM's write address and
// injection-fired flag, its read results (message-port valid, uncorrectable flag, word
// address) and the lane tag of the tree sequencer's message-port result.
public_flat_rd -module "hce_cts_tree_stack" -var "ram_wr_addr"
public_flat_rd -module "hce_cts_tree_stack" -var "inj_fired_o"
public_flat_rd -module "hce_cts_tree_stack" -var "m_rd_valid_o"
public_flat_rd -module "hce_cts_tree_stack" -var "rd_uncorr_o"
public_flat_rd -module "hce_cts_tree_stack" -var "rd_addr_o"
public_flat_rd -module "hce_cts_tree" -var "m_lane_s2_q"
// Spill-credit probes of test_tree_spill_credit, read only: the write DMA's closed-burst head
// (valid, burst fields, taken), its AW request, the per-core spill room and park flags, and the
// output arbiter's per-core credit-exhausted flags.
public_flat_rd -module "hce_wdma" -var "bq_valid"
public_flat_rd -module "hce_wdma" -var "bq"
public_flat_rd -module "hce_wdma" -var "bq_ready"
public_flat_rd -module "hce_wdma" -var "aw_valid_o"
public_flat_rd -module "hce_wdma" -var "spill_room"
public_flat_rd -module "hce_wdma" -var "park_valid_q"
public_flat_rd -module "hce_wdma" -var "park_filling_q"
public_flat_rd -module "hce_wdma" -var "wlen_valid"
public_flat_rd -module "hce_out_arb" -var "spill_full"
