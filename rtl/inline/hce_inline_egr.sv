// hce_inline_egr: egress of the inline unit: packets out of the buffer in arrival order.
// Function : serves the packet-table entries in arrival order. A cut-through packet (RECORD,
//            unhashed, too-long) leaves word by word as soon as each word is written; an APPEND
//            packet waits for the end of its hash and then leaves with its data words (TLAST
//            cleared on the last) followed by its digest words (TUSER digest, TLAST and status
//            on the last), or without digest words when the hash ended in error. Reads share
//            the buffer's read port; results go through a 4-entry output FIFO to m_axis. The
//            TLAST beat carries the packet's status (DATA_ECC when one of its beats left
//            poisoned) and marks the packet done in the table. A flushed packet leaves nothing,
//            or, if its output had started, one null beat with TLAST and ABORTED.
// Latency  : a word written into the buffer is on m_axis 4 cycles later at the earliest
//            (read request, RAM, decode, output FIFO).
// Handshake: m_axis valid/ready, from the output FIFO's flops. Reads are issued only against
//            free output-FIFO entries, so a returning word never waits.
module hce_inline_egr
  import hce_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AW = 11,
    parameter int unsigned PKTS = 16,
    parameter int unsigned DGN_W = 6,
    parameter int unsigned RD_TAG_W = $clog2(PKTS) + 3,
    localparam int unsigned BB = AXI_DATA_W / 8,
    localparam int unsigned PW = $clog2(PKTS),
    localparam int unsigned WORD_DATA_W = AXI_DATA_W + BB + 2
) (
    input logic clk_i,  // aclk
    input logic rst_ni,  // aclk reset, active low
    // Manager stream
    output logic m_axis_tvalid_o,  // beat valid
    input logic m_axis_tready_i,  // beat taken
    output logic [AXI_DATA_W-1:0] m_axis_tdata_o,  // data
    output logic [BB-1:0] m_axis_tkeep_o,  // kept bytes
    output logic m_axis_tlast_o,  // last beat
    output logic [INL_TID_W-1:0] m_axis_tid_o,  // TID
    output hce_inline_tuser_t m_axis_tuser_o,  // digest, status, poison
    // Packet table
    input logic [PKTS-1:0] ent_vld_i,
    input logic [PKTS-1:0][INL_TID_W-1:0] ent_tid_i,
    input logic [PKTS-1:0][AW:0] ent_start_i,
    input logic [PKTS-1:0][AW:0] ent_end_i,
    input logic [PKTS-1:0][DGN_W-1:0] ent_dg_n_i,
    input logic [PKTS-1:0] ent_in_done_i,
    input logic [PKTS-1:0] ent_cut_i,
    input logic [PKTS-1:0] ent_flushed_i,
    input logic [PKTS-1:0] ent_hash_end_i,
    input logic [PKTS-1:0] ent_egr_done_i,
    input hce_status_e [PKTS-1:0] ent_status_i,
    input logic [AW:0] wr_ptr_i,  // ingress write pointer
    input logic avail_i,  // idx holds a packet
    output logic adv_o,  // idx moves on
    output logic on_o,  // serving idx_o
    output logic [PW-1:0] idx_o,  // packet served
    output logic [AW:0] ptr_o,  // its next word
    output logic [PKTS-1:0] done_o,  // packets that left
    output logic poison_o,  // a poisoned beat left
    output logic [PW-1:0] poison_pkt_o,  // its packet
    // Buffer read port
    output logic rd_req_o,  // read offered
    input logic rd_gnt_i,  // read taken
    output logic [AW-1:0] rd_addr_o,  // word address
    output logic [RD_TAG_W-1:0] rd_tag_o,  // returned with data
    input logic rd_valid_i,  // an egress read returns
    input logic [RD_TAG_W-1:0] rd_tag_i,  // its tag
    input logic [WORD_DATA_W-1:0] rd_data_i,  // corrected word
    input logic rd_uncorr_i  // uncorrectable word
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(OUT_DEPTH + 1);

  if (RD_TAG_W < PW + 3) begin : gen_err_tag
    $error("hce_inline_egr: RD_TAG_W too small");
  end

  // Read tag: entry, digest word, forced TLAST (last digest word), cleared TLAST (data's last
  // word of a packet with digest words).
  typedef struct packed {
    logic          dgst;
    logic          force_last;
    logic          clear_last;
    logic [PW-1:0] idx;
  } tag_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BB-1:0]         keep;
    logic                  last;
    logic [INL_TID_W-1:0]  tid;
    hce_inline_tuser_t     user;
  } out_beat_t;

  typedef enum logic [1:0] {
    EG_IDLE  = 2'd0,  // waiting for the entry at idx to be ready
    EG_DATA  = 2'd1,  // issuing data words
    EG_DGST  = 2'd2,  // issuing digest words
    EG_DRAIN = 2'd3   // flushed mid-packet: wait for reads in flight, then the null beat
  } eg_state_e;

  eg_state_e               st_q;
  eg_state_e               st_d;
  logic        [   PW-1:0] idx_q;
  logic        [   PW-1:0] idx_d;
  logic        [     AW:0] ptr_q;
  logic        [     AW:0] ptr_d;
  logic        [DGN_W-1:0] dg_k_q;
  logic        [DGN_W-1:0] dg_k_d;
  logic                    with_dg_q;
  logic                    with_dg_d;
  logic                    started_q;  // a beat of the packet at idx was issued
  logic                    started_d;
  logic        [CNT_W-1:0] inflight_q;
  logic        [CNT_W-1:0] fifo_cnt;
  logic                    credit;
  logic                    ent_ready;
  logic                    data_avail;
  logic                    data_end;
  logic                    issue;
  logic                    null_push;
  logic                    done_skip;
  tag_t                    tag_iss;
  tag_t                    tag_ret;
  logic                    ret_last;
  logic                    ret_poison;
  logic                    pkt_poison_q;
  logic                    tlast_sent_q;  // the packet at the return stage ended
  out_beat_t               ret_beat;
  out_beat_t               fifo_in;
  out_beat_t               fifo_out;
  logic                    fifo_push;
  logic                    fifo_ready;
  hce_status_e             ret_status;

  // ---------------------------------------------------------------------------------------------
  // Issue: state per entry
  // ---------------------------------------------------------------------------------------------
  assign credit = (32'(inflight_q) + 32'(fifo_cnt)) < OUT_DEPTH;
  // The entry at idx is the next packet in arrival order once it is allocated and not done.
  assign ent_ready = avail_i && ent_vld_i[idx_q] && !ent_egr_done_i[idx_q];
  assign data_end = ent_in_done_i[idx_q] && (ptr_q == ent_end_i[idx_q]);
  assign data_avail = (ptr_q != wr_ptr_i) && !data_end;

  always_comb begin
    st_d = st_q;
    idx_d = idx_q;
    ptr_d = ptr_q;
    dg_k_d = dg_k_q;
    with_dg_d = with_dg_q;
    started_d = started_q;
    issue = 1'b0;
    null_push = 1'b0;
    done_skip = 1'b0;
    tag_iss = '0;
    tag_iss.idx = idx_q;
    case (st_q)
      EG_IDLE: begin
        if (ent_ready) begin
          ptr_d = ent_start_i[idx_q];
          dg_k_d = '0;
          started_d = 1'b0;
          if (ent_flushed_i[idx_q]) begin
            done_skip = 1'b1;
            idx_d = idx_q + 1'b1;
          end else if (ent_cut_i[idx_q]) begin
            with_dg_d = 1'b0;
            st_d = EG_DATA;
          end else if (ent_hash_end_i[idx_q]) begin
            with_dg_d = (ent_status_i[idx_q] == ST_OK) && (ent_dg_n_i[idx_q] != '0);
            st_d = EG_DATA;
          end
        end
      end
      EG_DATA: begin
        if (ent_flushed_i[idx_q]) begin
          st_d = EG_DRAIN;
        end else if (data_end) begin
          // Every data word is issued; the TLAST word's return marks the packet done.
          if (with_dg_q) begin
            st_d = EG_DGST;
          end else begin
            st_d  = EG_IDLE;
            idx_d = idx_q + 1'b1;
          end
        end else if (data_avail && credit) begin
          issue = rd_gnt_i;
          tag_iss.clear_last = with_dg_q;
          if (rd_gnt_i) begin
            ptr_d = ptr_q + 1'b1;
            started_d = 1'b1;
          end
        end
      end
      EG_DGST: begin
        if (ent_flushed_i[idx_q]) begin
          st_d = EG_DRAIN;
        end else if (credit) begin
          issue = rd_gnt_i;
          tag_iss.dgst = 1'b1;
          tag_iss.force_last = (dg_k_q == ent_dg_n_i[idx_q] - 1'b1);
          if (rd_gnt_i) begin
            ptr_d  = ptr_q + 1'b1;
            dg_k_d = dg_k_q + 1'b1;
            if (tag_iss.force_last) begin
              st_d  = EG_IDLE;
              idx_d = idx_q + 1'b1;
            end
          end
        end
      end
      EG_DRAIN: begin
        // The null beat goes out after every read in flight has returned, unless one of them
        // already carried TLAST.
        if ((inflight_q == '0) && fifo_ready) begin
          null_push = started_q && !tlast_sent_q;
          done_skip = 1'b1;
          st_d = EG_IDLE;
          idx_d = idx_q + 1'b1;
        end
      end
      default: st_d = EG_IDLE;
    endcase
  end

  assign rd_req_o = ((st_q == EG_DATA) && !ent_flushed_i[idx_q] && !data_end && data_avail &&
                     credit) || ((st_q == EG_DGST) && !ent_flushed_i[idx_q] && credit);
  assign rd_addr_o = ptr_q[AW-1:0];
  assign rd_tag_o = RD_TAG_W'(tag_iss);
  assign adv_o = (idx_d != idx_q);
  assign on_o = (st_q == EG_DATA) || (st_q == EG_DGST) || (st_q == EG_DRAIN);
  assign idx_o = idx_q;
  assign ptr_o = ptr_q;

  // ---------------------------------------------------------------------------------------------
  // Return: beat, TLAST, status, poison
  // ---------------------------------------------------------------------------------------------
  assign tag_ret = tag_t'(rd_tag_i[$bits(tag_t)-1:0]);
  assign ret_last = tag_ret.force_last ||
      (!tag_ret.dgst && !tag_ret.clear_last && rd_data_i[AXI_DATA_W+BB]);
  assign ret_poison = rd_uncorr_i;
  assign ret_status = (ent_status_i[tag_ret.idx] == ST_OK && (pkt_poison_q || ret_poison)) ?
      ST_DATA_ECC : ent_status_i[tag_ret.idx];

  assign ret_beat.data = rd_data_i[AXI_DATA_W-1:0];
  assign ret_beat.keep = rd_data_i[AXI_DATA_W+:BB];
  assign ret_beat.last = ret_last;
  assign ret_beat.tid = ent_tid_i[tag_ret.idx];
  assign ret_beat.user.poison = ret_poison;
  assign ret_beat.user.dgst = tag_ret.dgst;
  assign ret_beat.user.status = ret_last ? ret_status : ST_OK;

  always_comb begin
    fifo_in = ret_beat;
    if (null_push) begin
      fifo_in = '0;
      fifo_in.last = 1'b1;
      fifo_in.tid = ent_tid_i[idx_q];
      fifo_in.user.status = ST_ABORTED;
    end
  end
  assign fifo_push = rd_valid_i || null_push;

  always_comb begin
    done_o = '0;
    if (rd_valid_i && ret_last) begin
      done_o[tag_ret.idx] = 1'b1;
    end
    if (done_skip) begin
      done_o[idx_q] = 1'b1;
    end
  end
  assign poison_o = rd_valid_i && ret_poison;
  assign poison_pkt_o = tag_ret.idx;

  hce_sync_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(m_axis_tvalid_o),
      .out_ready_i(m_axis_tready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_cnt)
  );

  assign m_axis_tdata_o = fifo_out.data;
  assign m_axis_tkeep_o = fifo_out.keep;
  assign m_axis_tlast_o = fifo_out.last;
  assign m_axis_tid_o   = fifo_out.tid;
  assign m_axis_tuser_o = fifo_out.user;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q         <= EG_IDLE;
      idx_q        <= '0;
      ptr_q        <= '0;
      dg_k_q       <= '0;
      with_dg_q    <= 1'b0;
      started_q    <= 1'b0;
      inflight_q   <= '0;
      pkt_poison_q <= 1'b0;
      tlast_sent_q <= 1'b0;
    end else begin
      st_q       <= st_d;
      idx_q      <= idx_d;
      ptr_q      <= ptr_d;
      dg_k_q     <= dg_k_d;
      with_dg_q  <= with_dg_d;
      started_q  <= started_d;
      inflight_q <= inflight_q + CNT_W'(issue) - CNT_W'(rd_valid_i);
      // Poison and TLAST of the packet at the return stage (returns come in issue order).
      // At a drain (nothing in flight) the last return is the current packet's if it started.
      if (rd_valid_i) begin
        pkt_poison_q <= ret_last ? 1'b0 : (pkt_poison_q || ret_poison);
        tlast_sent_q <= ret_last;
      end
    end
  end

endmodule
