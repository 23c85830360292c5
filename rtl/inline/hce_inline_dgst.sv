// hce_inline_dgst: digest writer of the inline unit: an APPEND job's output into its slot.
// Function : takes the output words of inline jobs (hce_out_word_t, tagged with the packet)
//            and packs their bytes into stream words in the packet's digest slot, which
//            follows the packet's last data word. At 128 bits two 8-byte output words make one
//            buffer word (the first is held per packet, since two jobs' bursts may interleave);
//            a remainder is written with TKEEP on its valid bytes when the STATUS word comes.
//            The STATUS word ends the packet's hash (hend_o with the status). Words of a
//            cancelled packet (too-long, flush) are dropped: its slot is not kept. The engine
//            abort (an engine-only reset: no job in flight sends its STATUS word) clears the
//            slot state of every packet.
// Latency  : a buffer write one cycle after its output word; hend_o in the STATUS word's cycle
//            (the remainder write follows one cycle later, before any egress read of the slot).
// Handshake: in_valid_i without ready: one word per cycle is always taken; the buffer write
//            port gives this writer priority.
module hce_inline_dgst
  import hce_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AW = 11,
    parameter int unsigned PKTS = 16,
    parameter int unsigned DGN_W = 6,
    localparam int unsigned BB = AXI_DATA_W / 8,
    localparam int unsigned PW = $clog2(PKTS),
    localparam int unsigned WORD_DATA_W = AXI_DATA_W + BB + 2
) (
    input  logic                                       clk_i,          // aclk
    input  logic                                       rst_ni,         // aclk reset, active low
    // Output words of inline jobs
    input  logic                                       in_valid_i,     // word offered (taken)
    input  logic          [         PW-1:0]            in_pkt_i,       // its packet
    input  hce_out_word_t                              in_word_i,      // DATA or STATUS
    // Packet table
    input  logic          [       PKTS-1:0]            ent_vld_i,
    input  logic          [       PKTS-1:0][     AW:0] ent_end_i,
    input  logic          [       PKTS-1:0][DGN_W-1:0] ent_dg_n_i,
    input  logic          [       PKTS-1:0]            ent_cancel_i,
    input  logic                                       abort_i,        // engine-only reset
    output logic                                       hend_o,         // a hash ended
    output logic          [         PW-1:0]            hend_pkt_o,     // its packet
    output hce_status_e                                hend_status_o,  // its status
    // Buffer write (always taken)
    output logic                                       wr_o,           // write
    output logic          [         AW-1:0]            wr_addr_o,      // word address
    output logic          [WORD_DATA_W-1:0]            wr_data_o       // word
);

  localparam int unsigned HALVES = BB / WORD_BYTES;  // 8-byte output words per buffer word

  if (HALVES != 1 && HALVES != 2) begin : gen_err_w
    $error("hce_inline_dgst: AXI_DATA_W must be 64 or 128");
  end

  logic [       PKTS-1:0][ DGN_W-1:0] k_q;  // digest words written per packet
  logic [       PKTS-1:0]             hv_q;  // a first 8-byte word is held
  logic [       PKTS-1:0][WORD_W-1:0] half_q;
  logic [       PKTS-1:0][       3:0] half_nb_q;
  logic                               wr_q;
  logic [         AW-1:0]             wr_addr_q;
  logic [WORD_DATA_W-1:0]             wr_data_q;
  logic                               take_data;
  logic                               take_stat;
  logic                               live;
  logic                               room;
  logic                               wr_d;
  logic [WORD_DATA_W-1:0]             wr_data_d;
  logic [            7:0]             keep_lo;
  logic [            7:0]             keep_hi;

  assign live = ent_vld_i[in_pkt_i] && !ent_cancel_i[in_pkt_i];
  assign room = k_q[in_pkt_i] < ent_dg_n_i[in_pkt_i];
  assign take_data = in_valid_i && (in_word_i.kind == OUT_DATA) && live && room;
  assign take_stat = in_valid_i && (in_word_i.kind == OUT_STATUS);

  // TKEEP of nbytes valid bytes from byte 0.
  function automatic logic [7:0] keep_of(logic [3:0] nbytes);
    return 8'((9'd1 << nbytes) - 9'd1);
  endfunction

  always_comb begin
    keep_lo = keep_of(in_word_i.nbytes);
    keep_hi = 8'h00;
    wr_d = 1'b0;
    wr_data_d = '0;
    if (HALVES == 1) begin
      wr_d = take_data;
      wr_data_d = WORD_DATA_W'({1'b1, 1'b0, keep_lo, in_word_i.data});
    end else begin
      if (take_data && hv_q[in_pkt_i]) begin
        wr_d = 1'b1;
        keep_hi = keep_lo;
        wr_data_d = WORD_DATA_W'({
          1'b1, 1'b0, keep_hi, keep_of(half_nb_q[in_pkt_i]), in_word_i.data, half_q[in_pkt_i]
        });
      end else if (take_stat && hv_q[in_pkt_i] && live) begin
        wr_d = 1'b1;
        wr_data_d = WORD_DATA_W'({
          1'b1, 1'b0, 8'h00, keep_of(half_nb_q[in_pkt_i]), 64'd0, half_q[in_pkt_i]
        });
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q  <= '0;
      hv_q <= '0;
      wr_q <= 1'b0;
    end else begin
      wr_q <= wr_d;
      if (wr_d) begin
        k_q[in_pkt_i] <= k_q[in_pkt_i] + 1'b1;
      end
      if (HALVES == 2) begin
        if (take_data) begin
          hv_q[in_pkt_i] <= !hv_q[in_pkt_i];
        end
      end
      // The STATUS word closes the packet's slot state for the next packet in the entry; an
      // engine-only reset ends every job in flight without its STATUS word, so it closes all.
      if (take_stat) begin
        k_q[in_pkt_i]  <= '0;
        hv_q[in_pkt_i] <= 1'b0;
      end
      if (abort_i) begin
        k_q  <= '0;
        hv_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (HALVES == 2 && take_data && !hv_q[in_pkt_i]) begin
      half_q[in_pkt_i]    <= in_word_i.data;
      half_nb_q[in_pkt_i] <= in_word_i.nbytes;
    end
    if (wr_d) begin
      wr_addr_q <= AW'(ent_end_i[in_pkt_i] + (AW + 1)'(k_q[in_pkt_i]));
      wr_data_q <= wr_data_d;
    end
  end

  assign wr_o = wr_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = wr_data_q;
  assign hend_o = take_stat;
  assign hend_pkt_o = in_pkt_i;
  assign hend_status_o = in_word_i.status;

endmodule
