// hce_core_mctl: masked round sequencing of the unified core (MASKED_KECCAK = 1).
// Function : holds the masked flag of the queued command and of the running Keccak job (set by
//            its CORE_INIT). In a masked job the core controller's Keccak start cycle is an L
//            cycle (refresh, absorb, linear layer) and each of its rounds an N cycle (DOM
//            registers) and a C cycle (compress, iota, next linear layer); the controller's
//            round counter advances only in C cycles (kec_adv_o). A permutation starts only with
//            the PRNG's window fresh and no reseed due (kec_go_o); an N cycle waits for a fresh
//            window (the round holds). L and N cycles take the window. Once lane 0's job has
//            ended (drop_i: aborted, or ended ST_ENTROPY_TIMEOUT while it waited for seeds) its
//            queued and running permutations need no randomness: they start and advance at
//            once, without L, N or C cycles, and write neither share bank, so a core whose job
//            was ended while its PRNG has no seed still drains; the next CORE_INIT sets the flag
//            of the next job.
// Latency  : L, then N and C per round: 49 cycles of work, plus one N wait after L while the
//            PRNG refills (the window is ready two cycles after a take): 50 per block.
// Handshake: none; kec_round_i is the controller's Keccak round strobe (start cycle or round
//            phase), cmd_accept_i the controller's command accept.
module hce_core_mctl
  import hce_pkg::*;
  import hce_core_pkg::*;
(
    input  logic clk_i,           // eclk
    input  logic rst_ni,          // eclk reset, active low
    // Command and job flag
    input  logic cmd_accept_i,    // a command enters the controller's queue
    input  logic cmd_masked_i,    // ... its masked flag
    input  logic init_kec_i,      // Keccak CORE_INIT starts (the queued command)
    input  logic init_sha_i,      // SHA-2 CORE_INIT starts
    output logic job_masked_o,    // the running Keccak job is masked
    // Controller round strobe and its gates
    input  logic kec_round_i,     // Keccak start cycle or round phase
    input  logic kec_hold_i,      // the controller's Keccak start waits for kec_go_o alone
    input  logic drop_i,          // lane 0's job has ended: no randomness, no share writes
    output logic kec_adv_o,       // the round counter may advance
    output logic kec_go_o,        // a Keccak block or permutation may start
    // PRNG
    input  logic rnd_ready_i,     // window fresh
    input  logic rnd_start_ok_i,  // window fresh and no reseed due
    output logic rnd_take_o,      // window consumed
    output logic perm_start_o,    // a masked permutation starts (pulse)
    output logic perm_busy_o,     // a masked permutation runs
    output logic rnd_wait_o,      // an N cycle or a masked start waits for the PRNG
    // Masked round controls
    output logic lin_o,           // L cycle
    output logic dom_en_o,        // N cycle
    output logic last_o,          // the C cycle is round 23's
    output logic bank_we_o        // share banks take the round output (L or C)
);

  localparam int unsigned RND_W = $clog2(KECCAK_ROUNDS);
  localparam logic [RND_W-1:0] RND_LAST = RND_W'(KECCAK_ROUNDS - 1);

  logic pend_masked_q;
  logic job_masked_q;
  logic perm_q;
  logic perm_d;
  logic comp_q;  // next round cycle is C
  logic comp_d;
  logic [RND_W-1:0] rnd_q;
  logic [RND_W-1:0] rnd_d;
  logic start;
  logic cyc_n;
  logic cyc_c;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_masked_q <= 1'b0;
      job_masked_q  <= 1'b0;
    end else begin
      if (cmd_accept_i) begin
        pend_masked_q <= cmd_masked_i;
      end
      if (init_kec_i) begin
        job_masked_q <= pend_masked_q;
      end else if (init_sha_i) begin
        job_masked_q <= 1'b0;
      end
    end
  end

  // The controller's start cycle is the first round strobe outside a masked permutation.
  assign start = job_masked_q && kec_round_i && !perm_q && !drop_i;
  assign cyc_n = perm_q && !comp_q && rnd_ready_i && !drop_i;
  assign cyc_c = perm_q && comp_q && !drop_i;

  always_comb begin
    perm_d = perm_q;
    comp_d = comp_q;
    rnd_d  = rnd_q;
    if (drop_i) begin
      perm_d = 1'b0;
      comp_d = 1'b0;
    end else if (start) begin
      perm_d = 1'b1;
      comp_d = 1'b0;
      rnd_d  = '0;
    end else if (cyc_n) begin
      comp_d = 1'b1;
    end else if (cyc_c) begin
      comp_d = 1'b0;
      rnd_d  = rnd_q + RND_W'(1);
      if (rnd_q == RND_LAST) begin
        perm_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_q <= 1'b0;
      comp_q <= 1'b0;
      rnd_q  <= '0;
    end else begin
      perm_q <= perm_d;
      comp_q <= comp_d;
      rnd_q  <= rnd_d;
    end
  end

  assign job_masked_o = job_masked_q;
  assign kec_adv_o = !job_masked_q || cyc_c || drop_i;
  assign kec_go_o = !job_masked_q || rnd_start_ok_i || drop_i;
  assign rnd_take_o = start || cyc_n;
  assign perm_start_o = start;
  assign perm_busy_o = perm_q;
  assign rnd_wait_o = !drop_i && ((perm_q && !comp_q && !rnd_ready_i) ||
      (job_masked_q && kec_hold_i));
  assign lin_o = start;
  assign dom_en_o = cyc_n;
  assign last_o = (rnd_q == RND_LAST);
  assign bank_we_o = start || cyc_c;

endmodule
