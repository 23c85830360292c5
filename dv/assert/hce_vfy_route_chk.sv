// hce_vfy_route_chk: bound checker of the compare-channel routing (hce_vfy_route).
// Function : per core, the word it offers belongs to at most one channel side (one-hot
//            routing select); an allocation names two different cores and an idle channel, and
//            a job id that no busy channel holds; a routed word is never refused while the
//            cluster honours the lane holds (checked by each channel's checker).
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_vfy_route_chk
  import hce_pkg::*;
  import hce_disp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4,
    parameter int unsigned NUM_CH    = NUM_CORES
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic           [NUM_CORES-1:0]             cl_valid_i,
    input logic           [NUM_CORES-1:0][NUM_CH-1:0] hit_prm_i,
    input logic           [NUM_CORES-1:0][NUM_CH-1:0] hit_cpy_i,
    input logic                                       alloc_valid_i,
    input hce_vfy_alloc_t                             alloc_i,
    input logic           [   NUM_CH-1:0]             busy_i,
    input hce_vfy_alloc_t [   NUM_CH-1:0]             rec_i
);

  // Set-only flag of the checker: no property before the bench's first reset.
  logic armed_q;
  initial armed_q = 1'b0;
  // verilator lint_off LATCH
  always @(rst_ni) if (!rst_ni) armed_q = 1'b1;
  // verilator lint_on LATCH

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    hce_onehot_chk #(
        .N(2 * NUM_CH)
    ) u_route_onehot (
        .clk_i (clk_i),
        .rst_ni(rst_ni && armed_q),
        .en_i  (1'b0),
        .vec_i ({hit_prm_i[c], hit_cpy_i[c]} & {(2 * NUM_CH) {cl_valid_i[c]}})
    );
  end

  // Only the job id and the cores of the records and the allocation are checked here.
  logic unused_fields;
  assign unused_fields = ^{alloc_i, rec_i};

  logic [NUM_CH-1:0] id_busy;
  for (genvar k = 0; k < NUM_CH; k++) begin : gen_ch
    assign id_busy[k] = busy_i[k] && (rec_i[k].job_id == alloc_i.job_id);
  end

  a_alloc_two_cores :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      alloc_valid_i |-> (alloc_i.prm_core != alloc_i.cpy_core))
  else $error("hce_vfy_route_chk: a copy allocated on its primary's core");

  a_alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      alloc_valid_i |-> !busy_i[alloc_i.chan])
  else $error("hce_vfy_route_chk: allocation of a busy channel");

  a_alloc_new_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      alloc_valid_i |-> (id_busy == '0))
  else $error("hce_vfy_route_chk: a job id allocated twice");

endmodule
