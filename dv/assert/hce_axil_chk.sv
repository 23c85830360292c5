// hce_axil_chk: AXI4-Lite subordinate protocol checker (concurrent SVA, bound on a s_axil port).
// Function : handshake stability on all five channels (a stalled valid stays high with a stable
//            payload: AW, W, AR from the manager; B, R from the subordinate); a B only for a
//            write whose AW and W have both been accepted, an R only for an accepted AR (the
//            responses of a channel follow its requests one for one, in order, as AXI4-Lite has
//            no IDs); BRESP and RRESP never EXOKAY (no exclusive access in AXI4-Lite); B and R
//            valid low during reset; valid and ready never unknown out of reset.
// Latency  : properties sampled at the rising edge of clk_i.
// Handshake: observes only.
module hce_axil_chk #(
    parameter int unsigned ADDR_W = 14,
    parameter int unsigned MAX_OUTSTANDING = 15  // bound of the request/response counters
) (
    input logic              clk_i,      // clock
    input logic              rst_ni,     // reset, active low
    input logic              awvalid_i,  // AW valid
    input logic              awready_i,  // AW ready
    input logic [ADDR_W-1:0] awaddr_i,   // AW address
    input logic [       2:0] awprot_i,   // AW protection
    input logic              wvalid_i,   // W valid
    input logic              wready_i,   // W ready
    input logic [      31:0] wdata_i,    // W data
    input logic [       3:0] wstrb_i,    // W strobes
    input logic              bvalid_i,   // B valid
    input logic              bready_i,   // B ready
    input logic [       1:0] bresp_i,    // B response
    input logic              arvalid_i,  // AR valid
    input logic              arready_i,  // AR ready
    input logic [ADDR_W-1:0] araddr_i,   // AR address
    input logic [       2:0] arprot_i,   // AR protection
    input logic              rvalid_i,   // R valid
    input logic              rready_i,   // R ready
    input logic [      31:0] rdata_i,    // R data
    input logic [       1:0] rresp_i     // R response
);

  localparam int unsigned CNT_W = $clog2(MAX_OUTSTANDING + 2);
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  logic             aw_fire;
  logic             w_fire;
  logic             b_fire;
  logic             ar_fire;
  logic             r_fire;
  logic [CNT_W-1:0] aw_open_q;  // accepted AW without a B
  logic [CNT_W-1:0] w_open_q;  // accepted W without a B
  logic [CNT_W-1:0] ar_open_q;  // accepted AR without an R

  assign aw_fire = awvalid_i && awready_i;
  assign w_fire  = wvalid_i && wready_i;
  assign b_fire  = bvalid_i && bready_i;
  assign ar_fire = arvalid_i && arready_i;
  assign r_fire  = rvalid_i && rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + CNT_W'(aw_fire) - CNT_W'(b_fire);
      w_open_q  <= w_open_q + CNT_W'(w_fire) - CNT_W'(b_fire);
      ar_open_q <= ar_open_q + CNT_W'(ar_fire) - CNT_W'(r_fire);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   awvalid_i && !awready_i |=> awvalid_i && $stable(
      {awaddr_i, awprot_i}
  ))
  else $error("hce_axil_chk: AW dropped or changed while stalled");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wvalid_i && !wready_i |=> wvalid_i && $stable(
      {wdata_i, wstrb_i}
  ))
  else $error("hce_axil_chk: W dropped or changed while stalled");

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bvalid_i && !bready_i |=> bvalid_i && $stable(
      bresp_i
  ))
  else $error("hce_axil_chk: B dropped or changed while stalled");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arvalid_i && !arready_i |=> arvalid_i && $stable(
      {araddr_i, arprot_i}
  ))
  else $error("hce_axil_chk: AR dropped or changed while stalled");

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rvalid_i && !rready_i |=> rvalid_i && $stable(
      {rdata_i, rresp_i}
  ))
  else $error("hce_axil_chk: R dropped or changed while stalled");

  // ---------------------------------------------------------------------------------------------
  // Responses follow requests
  // ---------------------------------------------------------------------------------------------
  a_b_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> aw_open_q != '0)
  else $error("hce_axil_chk: B without an accepted AW");

  a_b_after_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> w_open_q != '0)
  else $error("hce_axil_chk: B without an accepted W");

  a_r_after_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> ar_open_q != '0)
  else $error("hce_axil_chk: R without an accepted AR");

  a_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (aw_open_q <= CNT_W'(MAX_OUTSTANDING)) && (w_open_q <= CNT_W'(MAX_OUTSTANDING))
                   && (ar_open_q <= CNT_W'(MAX_OUTSTANDING)))
  else $error("hce_axil_chk: more outstanding requests than MAX_OUTSTANDING");

  // ---------------------------------------------------------------------------------------------
  // Response codes, reset and known values
  // ---------------------------------------------------------------------------------------------
  a_bresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> bresp_i != RESP_EXOKAY)
  else $error("hce_axil_chk: BRESP EXOKAY on AXI4-Lite");

  a_rresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> rresp_i != RESP_EXOKAY)
  else $error("hce_axil_chk: RRESP EXOKAY on AXI4-Lite");

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !bvalid_i && !rvalid_i)
  else $error("hce_axil_chk: B or R valid during reset");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        awvalid_i,
        awready_i,
        wvalid_i,
        wready_i,
        bvalid_i,
        bready_i,
        arvalid_i,
        arready_i,
        rvalid_i,
        rready_i
      }
  ))
  else $error("hce_axil_chk: unknown valid or ready");

endmodule
