// hce_skid_buf: two-entry pipeline register that breaks the valid, ready and data paths.
// Function : an output register and a skid register. in_ready_o is the registered "skid
//            register empty"; a word that arrives while the output is stalled goes to the
//            skid register and moves to the output when it drains.
// Latency  : 1 cycle from in to out. One word per cycle with out_ready_i high.
// Handshake: valid/ready on both sides; out_valid_o and out_data_o come from flops, held
//            while out_ready_i is low.
module hce_skid_buf #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,        // clock
    input  logic             rst_ni,       // asynchronous reset, active low
    // Input
    input  logic             in_valid_i,   // word offered
    output logic             in_ready_o,   // skid register empty
    input  logic [WIDTH-1:0] in_data_i,    // word
    // Output
    output logic             out_valid_o,  // output register full
    input  logic             out_ready_i,  // output word taken
    output logic [WIDTH-1:0] out_data_o    // output word
);

  if (WIDTH < 1) begin : gen_err_width
    $error("hce_skid_buf: WIDTH must be at least 1");
  end

  logic             out_valid_q;
  logic             out_valid_d;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_fire;
  logic             out_free;
  logic             out_load_in;
  logic             out_load_skid;
  logic             skid_load;

  assign in_ready_o = ~skid_valid_q;
  assign in_fire = in_valid_i & ~skid_valid_q;
  assign out_free = ~out_valid_q | out_ready_i;

  // The skid register is drained first; it is only full while in_ready_o is low.
  always_comb begin
    out_load_skid = out_free & skid_valid_q;
    out_load_in   = out_free & ~skid_valid_q & in_fire;
    skid_load     = ~out_free & in_fire;
  end

  always_comb begin
    out_valid_d = out_valid_q;
    if (out_free) begin
      out_valid_d = skid_valid_q | in_fire;
    end
    skid_valid_d = skid_valid_q;
    if (out_load_skid) begin
      skid_valid_d = 1'b0;
    end else if (skid_load) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load_skid) begin
      out_data_q <= skid_data_q;
    end else if (out_load_in) begin
      out_data_q <= in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

endmodule
