// hce_inline_erst: engine-only reset boundary between hce_inline and the aclk-domain units.
// Function : hce_inline is reset by the port reset (aresetn only) and keeps its packets across an
//            engine-only reset; its partners (queue manager, routing, CSR block) are reset by
//            the aclk-domain reset, which asserts just after the port guard's acknowledge flop
//            rises. The cut window opens with that flop and closes once the aclk-domain reset,
//            seen only through a two-flop synchronizer, has been seen asserted and released
//            (three cycles after the release). In the window no job, command, read-beat or
//            digest-word handshake completes on either side and the unit sees its CSR and
//            queue inputs at 0, so no unit flop takes a value from a partner being reset.
//            busy_o: engine reset requested or window open; abort_o: the window's first cycle.
// Latency  : combinational masks; abort_o in the cycle after the acknowledge edge (the partners
//            are then in reset).
// Handshake: valid/ready pass through, both directions masked in the window.
module hce_inline_erst
  import hce_pkg::*;
  import hce_inline_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 8,
    parameter int unsigned NUM_QUEUES  = 8
) (
    input  logic                               clk_i,          // aclk
    input  logic                               rst_ni,         // port reset (aresetn only)
    input  logic                               eng_rst_ni,     // aclk-domain reset
    input  logic                               req_i,          // engine reset requested
    input  logic                               ack_i,          // port guard acknowledge
    output logic                               busy_o,         // engine held in reset
    output logic                               cut_o,          // cut window
    output logic                               abort_o,        // pulse: window opens
    // CSR and queue-manager inputs of the unit
    input  hce_inl_prof_t   [INL_PROFILES-1:0] prof_i,         // stream profiles
    output hce_inl_prof_t   [INL_PROFILES-1:0] prof_o,
    input  logic                               enable_i,       // INL_CTRL.enable
    output logic                               enable_o,
    input  logic                               flush_i,        // flush pulse
    output logic                               flush_o,
    input  logic            [  NUM_QUEUES-1:0] q_halted_i,     // queues halted
    output logic            [  NUM_QUEUES-1:0] q_halted_o,
    input  hce_scrub_ctrl_t                    scrub_i,        // scrub control
    output hce_scrub_ctrl_t                    scrub_o,
    input  hce_ecc_inj_t                       inj_i,          // injection request
    output hce_ecc_inj_t                       inj_o,
    // Job offer: unit -> queue manager
    input  logic                               u_job_valid_i,
    output logic                               u_job_ready_o,
    output logic                               e_job_valid_o,
    input  logic                               e_job_ready_i,
    // Hash-read commands: routing -> unit
    input  logic                               e_cmd_valid_i,
    output logic                               e_cmd_ready_o,
    output logic                               u_cmd_valid_o,
    input  logic                               u_cmd_ready_i,
    // Read streams: unit -> routing
    input  logic            [ NUM_STREAMS-1:0] u_out_valid_i,
    output logic            [ NUM_STREAMS-1:0] u_out_ready_o,
    output logic            [ NUM_STREAMS-1:0] e_out_valid_o,
    input  logic            [ NUM_STREAMS-1:0] e_out_ready_i,
    // Digest words: routing -> unit (always taken)
    input  logic                               e_dg_valid_i,
    output logic                               u_dg_valid_o
);

  logic run_s;  // aclk-domain reset released, synchronized
  logic cut_q;  // window, from the cycle after the acknowledge
  logic seen_q;  // the window has seen the aclk-domain reset asserted
  logic ack_q;
  logic cut;

  // The aclk-domain reset asserts asynchronously just after the edge at which ack_i rises, so
  // the window opens with ack_i itself (a flop of this clock); the reset is observed only
  // through the synchronizer. An aresetn resets the boundary into the window.
  hce_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_run_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (eng_rst_ni),
      .q_o   (run_s)
  );

  assign cut = ack_i || cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q  <= 1'b1;
      seen_q <= 1'b1;
      ack_q  <= 1'b0;
    end else begin
      cut_q <= ack_i || (cut_q && !(seen_q && run_s));
      ack_q <= ack_i;
      if (!cut) begin
        seen_q <= 1'b0;
      end else if (!run_s) begin
        seen_q <= 1'b1;
      end
    end
  end

  assign cut_o         = cut;
  assign busy_o        = req_i || cut;
  assign abort_o       = ack_i && !ack_q;

  assign prof_o        = cut ? '0 : prof_i;
  assign enable_o      = enable_i && !cut;
  assign flush_o       = flush_i && !cut;
  assign q_halted_o    = cut ? '0 : q_halted_i;
  assign scrub_o       = cut ? '0 : scrub_i;
  assign inj_o         = cut ? '0 : inj_i;

  assign e_job_valid_o = u_job_valid_i && !cut;
  assign u_job_ready_o = e_job_ready_i && !cut;
  assign u_cmd_valid_o = e_cmd_valid_i && !cut;
  assign e_cmd_ready_o = u_cmd_ready_i && !cut;
  assign e_out_valid_o = u_out_valid_i & {NUM_STREAMS{!cut}};
  assign u_out_ready_o = e_out_ready_i & {NUM_STREAMS{!cut}};
  assign u_dg_valid_o  = e_dg_valid_i && !cut;

endmodule
