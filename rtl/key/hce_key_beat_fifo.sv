// hce_key_beat_fifo: beat FIFO of one key-store FETCH stream (eclk), first-word fall-through.
// Function : DEPTH flop entries of hce_key_beat_t with wrap-around pointers and an occupancy
//            counter. An entry is zeroed in the edge its beat is taken, so no key byte stays in
//            the FIFO after the cluster has taken it; entries are zero after reset. SHARE1: each
//            entry also holds the beat's key share 1 (masked Keccak builds), zeroed alike.
// Latency  : a beat written into an empty FIFO is on out_o in the next cycle; one beat in and
//            one out per cycle.
// Handshake: in_valid_i is written only when the caller's credit allows (count_o); valid/ready
//            on the output. A write into a full FIFO is an error (checked by hce_key_chk).
module hce_key_beat_fifo
  import hce_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    parameter  bit          SHARE1  = 0,                 // entries hold a share-1 data word
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk_i,        // eclk
    input  logic                        rst_ni,       // reset, active low
    input  logic                        in_valid_i,   // beat written
    input  hce_key_beat_t               in_i,         // beat
    input  logic          [ WORD_W-1:0] in_data1_i,   // its share 1 (SHARE1)
    output logic                        out_valid_o,  // not empty
    input  logic                        out_ready_i,  // head beat taken
    output hce_key_beat_t               out_o,        // head beat
    output logic          [ WORD_W-1:0] out_data1_o,  // its share 1 (SHARE1, else 0)
    output logic          [COUNT_W-1:0] count_o       // stored beats
);

  localparam int unsigned PtrW = $clog2(DEPTH);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_err_depth
    $error("hce_key_beat_fifo: DEPTH must be a power of two and at least 2");
  end

  hce_key_beat_t [  DEPTH-1:0] mem_q;
  logic          [   PtrW-1:0] wr_ptr_q;
  logic          [   PtrW-1:0] rd_ptr_q;
  logic          [COUNT_W-1:0] cnt_q;
  logic                        pop;

  assign pop = out_ready_i && (cnt_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      cnt_q    <= '0;
    end else begin
      if (in_valid_i) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(1);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(1);
      end
      cnt_q <= cnt_q + COUNT_W'(in_valid_i) - COUNT_W'(pop);
    end
  end

  // A write never names the entry popped in the same cycle unless the FIFO is empty, when
  // nothing is popped.
  for (genvar e = 0; e < DEPTH; e++) begin : gen_entry
    logic wr_e;
    logic clr_e;

    assign wr_e  = in_valid_i && (wr_ptr_q == PtrW'(e));
    assign clr_e = pop && (rd_ptr_q == PtrW'(e));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mem_q[e] <= '0;
      end else if (wr_e || clr_e) begin
        mem_q[e] <= wr_e ? in_i : '0;
      end
    end
  end

  if (SHARE1) begin : gen_share1
    logic [DEPTH-1:0][WORD_W-1:0] mem1_q;

    for (genvar e = 0; e < DEPTH; e++) begin : gen_entry1
      logic wr1_e;
      logic clr1_e;

      assign wr1_e  = in_valid_i && (wr_ptr_q == PtrW'(e));
      assign clr1_e = pop && (rd_ptr_q == PtrW'(e));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          mem1_q[e] <= '0;
        end else if (wr1_e || clr1_e) begin
          mem1_q[e] <= wr1_e ? in_data1_i : '0;
        end
      end
    end

    assign out_data1_o = mem1_q[rd_ptr_q];
  end else begin : gen_no_share1
    logic unused_data1;

    assign unused_data1 = ^in_data1_i;
    assign out_data1_o  = '0;
  end

  assign out_valid_o = (cnt_q != '0);
  assign out_o       = mem_q[rd_ptr_q];
  assign count_o     = cnt_q;

endmodule
