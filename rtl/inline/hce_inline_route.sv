// hce_inline_route: the inline unit's job path in the bus domain (between the crossings, the
//                   queue manager, the read DMA, the write DMA and hce_inline).
// Function : the job offer becomes the queue manager's inline request (descriptor fields of a
//            one-shot job, tag and SQ index = packet index). An inline-flag table indexed by
//            job id (written by the job-table write, whose inline jobs skip the write DMA)
//            routes read commands to the hash reader or the read DMA, and output words to the
//            digest writer or the write DMA. Per stream, a count of commands in flight and
//            their source select the read-data mux in front of the crossing, so a stream
//            takes whole commands from one source in command order; a command from the other
//            source waits until the stream's commands have ended (a lane starts its next job's
//            read only after its last job's stream ended, so this wait is normally zero). An
//            inline STATUS word returns its job id to the queue manager; a collision with the
//            completion writer's return is held one cycle in a register.
// Latency  : combinational on every path (table lookup and 2:1 muxes); the held job-id return
//            leaves one cycle later.
// Handshake: valid/ready on the job offer, the commands, the read data and the output words;
//            the job-table write, the job-id returns and the digest-writer port are pulses.
module hce_inline_route
  import hce_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned DISPATCH_WINDOW = 16,
    parameter int unsigned INLINE_PKTS = 16,
    localparam int unsigned NS = 2 * NUM_CORES,
    localparam int unsigned PW = $clog2(INLINE_PKTS)
) (
    input  logic                                           clk_i,            // aclk
    input  logic                                           rst_ni,           // aclk reset
    // Job offer of the inline unit and the queue manager's inline request
    input  logic                                           job_valid_i,      // offered
    output logic                                           job_ready_o,      // taken
    input  hce_inl_job_t                                   job_i,            // the job
    output logic                                           qm_valid_o,       // request
    input  logic                                           qm_ready_i,       // granted
    output logic            [         7:0]                 qm_weight_o,      // profile weight
    output logic            [   QID_W-1:0]                 qm_queue_o,       // bound queue
    output logic            [         4:0]                 qm_pkt_o,         // packet index
    output logic            [   LEN_W-1:0]                 qm_out_len_o,     // output bytes
    output hce_desc_t                                      qm_desc_o,        // job fields
    // Job-table write of the queue manager; the write DMA's copy (memory jobs only)
    input  logic                                           jt_wr_valid_i,    // a job starts
    input  logic            [JOB_ID_W-1:0]                 jt_wr_job_id_i,   // its id
    input  logic                                           jt_wr_inl_i,      // inline job
    input  logic            [         4:0]                 jt_wr_pkt_i,      // its packet
    output logic                                           jt_wr_valid_o,    // to the write DMA
    // Read commands from the read-command crossing
    input  logic                                           cmd_valid_i,      // offered
    output logic                                           cmd_ready_o,      // taken
    input  hce_rd_cmd_t                                    cmd_i,            // command
    output logic                                           dcmd_valid_o,     // to the read DMA
    input  logic                                           dcmd_ready_i,     // taken
    output logic                                           icmd_valid_o,     // to the hash reader
    input  logic                                           icmd_ready_i,     // taken
    output hce_inl_rd_cmd_t                                icmd_o,           // stream, packet
    // Read data of the read DMA and of the hash reader; the mux output to the crossing
    input  logic            [      NS-1:0]                 d_valid_i,        // read DMA beat
    output logic            [      NS-1:0]                 d_ready_o,        // taken
    input  hce_rd_meta_t    [      NS-1:0]                 d_meta_i,         // side channel
    input  logic            [      NS-1:0][AXI_DATA_W-1:0] d_data_i,         // data
    input  logic            [      NS-1:0]                 i_valid_i,        // hash reader beat
    output logic            [      NS-1:0]                 i_ready_o,        // taken
    input  hce_rd_meta_t    [      NS-1:0]                 i_meta_i,         // side channel
    input  logic            [      NS-1:0][AXI_DATA_W-1:0] i_data_i,         // data
    output logic            [      NS-1:0]                 rd_valid_o,       // to the crossing
    input  logic            [      NS-1:0]                 rd_ready_i,       // taken
    output hce_rd_meta_t    [      NS-1:0]                 rd_meta_o,        // side channel
    output logic            [      NS-1:0][AXI_DATA_W-1:0] rd_data_o,        // data
    // Output words from the output FIFO; to the write DMA and to the digest writer
    input  logic                                           out_valid_i,      // word offered
    output logic                                           out_ready_o,      // taken
    input  hce_out_word_t                                  out_i,            // word
    output logic                                           w_valid_o,        // to the write DMA
    input  logic                                           w_ready_i,        // taken
    output logic                                           dg_valid_o,       // to the writer
    output logic            [      PW-1:0]                 dg_pkt_o,         // its packet
    // Job-id returns: completion writer and inline STATUS words, merged to the queue manager
    input  logic                                           cw_free_valid_i,  // memory job done
    input  logic            [JOB_ID_W-1:0]                 cw_free_id_i,     // its id
    output logic                                           free_valid_o,     // id returned
    output logic            [JOB_ID_W-1:0]                 free_id_o         // the id
);

  localparam int unsigned WIN = DISPATCH_WINDOW;
  localparam int unsigned WIN_W = $clog2(WIN);
  localparam int unsigned CNT_W = 4;  // commands in flight per stream (at most 15)

  if (INLINE_PKTS < 4 || INLINE_PKTS > 32) begin : gen_err_pkts
    $error("hce_inline_route: INLINE_PKTS must be 4..32");
  end
  if (DISPATCH_WINDOW < 4 || DISPATCH_WINDOW > MAX_WINDOW) begin : gen_err_window
    $error("hce_inline_route: DISPATCH_WINDOW must be 4..16");
  end

  // ---------------------------------------------------------------------------------------------
  // Job offer: a one-shot job of the profile snapshot over the packet's hashed bytes
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    qm_desc_o             = '0;
    qm_desc_o.op          = hce_op_e'(8'(job_i.snap.op));
    qm_desc_o.alg         = job_i.snap.alg;
    qm_desc_o.flags.first = 1'b1;
    qm_desc_o.flags.last  = 1'b1;
    qm_desc_o.key_slot    = 8'(job_i.snap.key_slot);
    qm_desc_o.tag         = 32'(job_i.pkt);
    qm_desc_o.out_len     = 32'(job_i.snap.out_len);
    qm_desc_o.src_len     = 32'(job_i.len);
  end

  assign qm_valid_o   = job_valid_i;
  assign job_ready_o  = qm_ready_i;
  assign qm_weight_o  = job_i.snap.weight;
  assign qm_queue_o   = job_i.snap.queue;
  assign qm_pkt_o     = job_i.pkt;
  assign qm_out_len_o = LEN_W'(job_i.snap.out_len);

  // ---------------------------------------------------------------------------------------------
  // Inline-flag table: written at each job launch, read by command and output-word job ids
  // ---------------------------------------------------------------------------------------------
  logic [  WIN-1:0]         inl_q;
  logic [  WIN-1:0][PW-1:0] pkt_q;
  logic [WIN_W-1:0]         wr_idx;

  assign wr_idx        = jt_wr_job_id_i[WIN_W-1:0];
  assign jt_wr_valid_o = jt_wr_valid_i && !jt_wr_inl_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inl_q <= '0;
    end else if (jt_wr_valid_i) begin
      inl_q[wr_idx] <= jt_wr_inl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (jt_wr_valid_i && jt_wr_inl_i) begin
      pkt_q[wr_idx] <= jt_wr_pkt_i[PW-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read commands: routed by the table; per stream a count of commands in flight and their
  // source (1: hash reader)
  // ---------------------------------------------------------------------------------------------
  logic [      NS-1:0][CNT_W-1:0] cnt_q;
  logic [      NS-1:0]            src_q;
  logic                           cmd_inl;
  logic [STREAM_W-1:0]            cmd_str;
  logic                           cmd_room;
  logic                           cmd_fire;
  logic [      NS-1:0]            pop_vec;  // per stream: a command's last beat passes the mux

  assign cmd_inl = inl_q[cmd_i.job_id[WIN_W-1:0]];
  assign cmd_str = cmd_i.stream;
  assign cmd_room = (cnt_q[cmd_str] == '0) ||
      ((src_q[cmd_str] == cmd_inl) && (cnt_q[cmd_str] != '1));

  assign dcmd_valid_o = cmd_valid_i && !cmd_inl && cmd_room;
  assign icmd_valid_o = cmd_valid_i && cmd_inl && cmd_room;
  assign icmd_o.stream = cmd_i.stream;
  assign icmd_o.pkt = 5'(pkt_q[cmd_i.job_id[WIN_W-1:0]]);
  assign cmd_ready_o = cmd_room && (cmd_inl ? icmd_ready_i : dcmd_ready_i);
  assign cmd_fire = cmd_valid_i && cmd_ready_o;

  for (genvar s = 0; s < NS; s++) begin : gen_stream
    logic push;
    logic pop;

    assign push = cmd_fire && (cmd_str == STREAM_W'(s));
    assign pop = rd_valid_o[s] && rd_ready_i[s] && rd_meta_o[s].last;
    assign pop_vec[s] = pop;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[s] <= '0;
        src_q[s] <= 1'b0;
      end else begin
        if (push && !pop) begin
          cnt_q[s] <= cnt_q[s] + 1'b1;
        end else if (pop && !push) begin
          cnt_q[s] <= cnt_q[s] - 1'b1;
        end
        if (push) begin
          src_q[s] <= cmd_inl;
        end
      end
    end

    // Whole commands from one source: the mux select moves only while the stream is idle.
    assign rd_valid_o[s] = src_q[s] ? i_valid_i[s] : d_valid_i[s];
    assign rd_meta_o[s]  = src_q[s] ? i_meta_i[s] : d_meta_i[s];
    assign rd_data_o[s]  = src_q[s] ? i_data_i[s] : d_data_i[s];
    assign d_ready_o[s]  = !src_q[s] && rd_ready_i[s];
    assign i_ready_o[s]  = src_q[s] && rd_ready_i[s];
  end

  // ---------------------------------------------------------------------------------------------
  // Output words: inline jobs' words to the digest writer (always taken), others to the write
  // DMA. An inline STATUS word returns its job id; it waits while an earlier return is held.
  // ---------------------------------------------------------------------------------------------
  logic                out_inl;
  logic                out_status;
  logic                inl_take;
  logic                inl_free;
  logic                hold_q;
  logic [JOB_ID_W-1:0] hold_id_q;

  assign out_inl    = inl_q[out_i.job_id[WIN_W-1:0]];
  assign out_status = (out_i.kind == OUT_STATUS);
  assign inl_take   = !out_status || !hold_q;
  assign w_valid_o  = out_valid_i && !out_inl;
  assign dg_valid_o = out_valid_i && out_inl && inl_take;
  assign dg_pkt_o   = pkt_q[out_i.job_id[WIN_W-1:0]];
  assign out_ready_o = out_inl ? inl_take : w_ready_i;
  assign inl_free   = dg_valid_o && out_status;

  // One return per cycle: the completion writer's first, then a held one, then this cycle's.
  always_comb begin
    free_valid_o = 1'b0;
    free_id_o    = '0;
    if (cw_free_valid_i) begin
      free_valid_o = 1'b1;
      free_id_o    = cw_free_id_i;
    end else if (hold_q) begin
      free_valid_o = 1'b1;
      free_id_o    = hold_id_q;
    end else if (inl_free) begin
      free_valid_o = 1'b1;
      free_id_o    = out_i.job_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q    <= 1'b0;
      hold_id_q <= '0;
    end else if (hold_q) begin
      hold_q <= cw_free_valid_i;
    end else if (inl_free && cw_free_valid_i) begin
      hold_q    <= 1'b1;
      hold_id_q <= out_i.job_id;
    end
  end

  // Fields used elsewhere: the TID and len_open of the offer (closed-length jobs only, the unit
  // offers a packet once its TLAST is in), the command's address and length (the hash reader
  // reads the whole packet), the word's payload (the digest writer takes it directly), the
  // per-stream command ends (read by the bound checker).
  logic unused_route;
  assign unused_route = ^{job_i.tid, job_i.len_open, jt_wr_pkt_i, cmd_i, out_i, pop_vec};

endmodule
