// hce_axis_chk: AXI4-Stream protocol checker (concurrent SVA), bound on a stream port.
// Function : AXI4-Stream rules for the transmitter of one port: after reset TVALID is known;
//            once TVALID is high it stays high until the transfer and TDATA, TKEEP, TLAST, TID
//            and TUSER stay stable; no beat has TSTRB semantics (TKEEP only). Cover points:
//            a null beat (TKEEP all low), a partial TKEEP, a TLAST beat, a stalled beat, and
//            (with DGST_BIT >= 0) an appended digest beat and a non-OK status on TLAST.
// Latency  : properties sampled at the rising edge of clk_i; disabled in reset.
// Handshake: observes only.
module hce_axis_chk #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W = 4,
    parameter int unsigned USER_W = 1,
    parameter int DGST_BIT = -1,  // TUSER bit of the digest flag, -1: none
    parameter int STATUS_LSB = -1,  // TUSER LSB of an 8-bit status field, -1: none
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input logic              clk_i,     // stream clock
    input logic              rst_ni,    // stream reset, active low
    input logic              tvalid_i,  // beat valid
    input logic              tready_i,  // beat taken
    input logic [DATA_W-1:0] tdata_i,   // data
    input logic [KEEP_W-1:0] tkeep_i,   // kept bytes
    input logic              tlast_i,   // last beat of the packet
    input logic [  ID_W-1:0] tid_i,     // stream id
    input logic [USER_W-1:0] tuser_i    // side band
);

  logic xfer;
  assign xfer = tvalid_i && tready_i;

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tvalid_i))
  else $error("hce_axis_chk: TVALID unknown");

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_i |=> tvalid_i)
  else $error("hce_axis_chk: TVALID dropped before the transfer");

  a_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_i |=> $stable(
      {tdata_i, tkeep_i, tlast_i, tid_i, tuser_i}
  ))
  else $error("hce_axis_chk: payload changed before the transfer");

  a_payload_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i |-> !$isunknown(
      {tkeep_i, tlast_i, tid_i, tuser_i}
  ))
  else $error("hce_axis_chk: TKEEP, TLAST, TID or TUSER unknown on a valid beat");

  c_null_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) xfer && (tkeep_i == '0));
  c_partial_keep :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      xfer && (tkeep_i != '0) && (tkeep_i != '1));
  c_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) xfer && tlast_i);
  c_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_i);

  if (DGST_BIT >= 0) begin : gen_dgst
    c_digest_beat :
    cover property (@(posedge clk_i) disable iff (!rst_ni) xfer && tuser_i[DGST_BIT]);
  end
  if (STATUS_LSB >= 0) begin : gen_status
    c_error_status :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        xfer && tlast_i && (tuser_i[STATUS_LSB+:8] != 8'h00));
    a_status_on_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tvalid_i && !tlast_i |-> (tuser_i[STATUS_LSB+:8] == 8'h00))
    else $error("hce_axis_chk: non-zero status on a beat without TLAST");
  end

endmodule
