// hce_req_ack_sync: valid/ready transfer of a quasi-static word between clock domains.
// Function : two-phase request/acknowledge. A source transfer captures src_data_i in a source
//            register and toggles the request; the destination sees the synchronized toggle
//            and presents the register's word; a destination transfer toggles the
//            acknowledge, which frees the source once synchronized back. The data register does
//            not change between the request toggle and the synchronized acknowledge, so the
//            data bus crosses without a synchronizer (constrain it with a max-delay of one
//            destination period).
// Latency  : src transfer to dst_valid_o 3 to 4 dst_clk_i cycles; dst transfer to src_ready_o
//            3 to 4 src_clk_i cycles. One word in flight.
// Handshake: valid/ready on both sides. Both resets must be asserted together.
module hce_req_ack_sync #(
    parameter int unsigned WIDTH = 32
) (
    // Source domain
    input  logic             src_clk_i,    // source clock
    input  logic             src_rst_ni,   // source reset, asynchronous, active low
    input  logic             src_valid_i,  // word offered
    output logic             src_ready_o,  // no word in flight: the offered word is taken
    input  logic [WIDTH-1:0] src_data_i,   // word
    // Destination domain
    input  logic             dst_clk_i,    // destination clock
    input  logic             dst_rst_ni,   // destination reset, asynchronous, active low
    output logic             dst_valid_o,  // word available
    input  logic             dst_ready_i,  // destination takes the word
    output logic [WIDTH-1:0] dst_data_o    // word, stable while dst_valid_o is high
);

  if (WIDTH < 1) begin : gen_err_width
    $error("hce_req_ack_sync: WIDTH must be at least 1");
  end

  logic             src_req_q;
  logic             src_ack_sync;
  logic [WIDTH-1:0] src_data_q;
  logic             src_fire;
  logic             dst_req_sync;
  logic             dst_ack_q;
  logic             dst_fire;

  // Source side: idle while the acknowledge has caught up with the request.
  assign src_ready_o = (src_req_q == src_ack_sync);
  assign src_fire = src_valid_i & src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_fire) begin
      src_req_q <= ~src_req_q;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_fire) begin
      src_data_q <= src_data_i;
    end
  end

  hce_sync_2ff #(
      .WIDTH(1)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  // Destination side: a word is pending while the request differs from the acknowledge.
  assign dst_valid_o = (dst_req_sync != dst_ack_q);
  assign dst_fire = dst_valid_o & dst_ready_i;
  assign dst_data_o = src_data_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_fire) begin
      dst_ack_q <= ~dst_ack_q;
    end
  end

  hce_sync_2ff #(
      .WIDTH(1)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

endmodule
