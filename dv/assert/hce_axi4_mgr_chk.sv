// hce_axi4_mgr_chk: protocol checker for the AXI4 manager port of the engine.
// Function : manager side: AR, AW and W hold valid and payload until ready; bursts are INCR,
//            full-width, beat-aligned, at most 16 beats, never cross 4 KiB and carry the fixed
//            cache 0011, prot 000, lock 0 and QoS 0 attributes; W beats match
//            the AW lengths in AW order (WLAST exactly on beat AWLEN, W may run ahead of AW);
//            outstanding bursts per ID class stay within the configured bounds. Subordinate
//            side (checked so that a faulty memory model is noticed): R and B hold valid and
//            payload, come only for outstanding IDs, B only after the burst's last W beat, and
//            R beats of one ID return in AR order with RLAST on the burst's last beat. With
//            R_ALWAYS_READY, RREADY is high whenever RVALID is (no read client stalls R).
// Latency  : none (assertions only).
// Handshake: observes the port; drives nothing.
module hce_axi4_mgr_chk #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned ADDR_W = 48,
    parameter int unsigned ID_W = 6,
    parameter int unsigned RD_DATA_MAX = 16,  // read DMA: RD_OUTSTANDING
    parameter int unsigned RD_DESC_MAX = 32,  // queue manager: PREFETCH_PER_QUEUE per queue
    parameter int unsigned RD_SPILL_MAX = 4,  // one per core
    parameter int unsigned WR_DATA_MAX = 8,  // write DMA: WR_OUTSTANDING
    parameter int unsigned WR_CPL_MAX = 8,  // completion records in flight
    parameter int unsigned WR_SPILL_MAX = 4,  // one per core
    parameter bit R_ALWAYS_READY = 1'b0,  // every read client accepts every beat (top level)
    localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8
) (
    input logic                  clk_i,      // aclk
    input logic                  rst_ni,     // aclk reset, active low
    // Write address
    input logic [      ID_W-1:0] awid_i,
    input logic [    ADDR_W-1:0] awaddr_i,
    input logic [           7:0] awlen_i,
    input logic [           2:0] awsize_i,
    input logic [           1:0] awburst_i,
    input logic [           3:0] awcache_i,
    input logic [           2:0] awprot_i,
    input logic                  awlock_i,
    input logic [           3:0] awqos_i,
    input logic                  awvalid_i,
    input logic                  awready_i,
    // Write data
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [BEAT_BYTES-1:0] wstrb_i,
    input logic                  wlast_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    // Write response
    input logic [      ID_W-1:0] bid_i,
    input logic [           1:0] bresp_i,
    input logic                  bvalid_i,
    input logic                  bready_i,
    // Read address
    input logic [      ID_W-1:0] arid_i,
    input logic [    ADDR_W-1:0] araddr_i,
    input logic [           7:0] arlen_i,
    input logic [           2:0] arsize_i,
    input logic [           1:0] arburst_i,
    input logic [           3:0] arcache_i,
    input logic [           2:0] arprot_i,
    input logic                  arlock_i,
    input logic [           3:0] arqos_i,
    input logic                  arvalid_i,
    input logic                  arready_i,
    // Read data
    input logic [      ID_W-1:0] rid_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  rvalid_i,
    input logic                  rready_i
);

  localparam int unsigned BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam int unsigned NUM_IDS = 1 << ID_W;

  // ---------------------------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i && !arready_i |=>
                   arvalid_i && $stable(
      {arid_i, araddr_i, arlen_i, arsize_i, arburst_i}
  ))
  else $error("hce_axi4_mgr_chk: AR changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i && !awready_i |=>
                   awvalid_i && $stable(
      {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}
  ))
  else $error("hce_axi4_mgr_chk: AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i && !wready_i |=>
                   wvalid_i && $stable(
      {wdata_i, wstrb_i, wlast_i}
  ))
  else $error("hce_axi4_mgr_chk: W changed before WREADY");

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && !rready_i |=>
                   rvalid_i && $stable(
      {rid_i, rdata_i, rresp_i, rlast_i}
  ))
  else $error("hce_axi4_mgr_chk: R changed before RREADY (subordinate)");

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_i |=>
                   bvalid_i && $stable(
      {bid_i, bresp_i}
  ))
  else $error("hce_axi4_mgr_chk: B changed before BREADY (subordinate)");

  if (R_ALWAYS_READY) begin : gen_r_always_ready
    a_r_always_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> rready_i)
    else $error("hce_axi4_mgr_chk: RREADY low while RVALID (a read client stalled R)");
  end

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {arvalid_i, awvalid_i, wvalid_i, rready_i, bready_i}
  ))
  else $error("hce_axi4_mgr_chk: manager valid or ready unknown");

  // ---------------------------------------------------------------------------------------------
  // Burst shape
  // ---------------------------------------------------------------------------------------------
  function automatic logic burst_ok(logic [11:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    logic [12:0] end_off;
    end_off = 13'(addr[11:0]) + ((13'(len) + 13'd1) << BEAT_LOG2);
    return (len <= 8'd15) && (burst == 2'b01) && (size == 3'(BEAT_LOG2)) &&
           (addr[BEAT_LOG2-1:0] == '0) && (end_off <= 13'd4096);
  endfunction

  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i |-> burst_ok(
      araddr_i[11:0], arlen_i, arsize_i, arburst_i
  ))
  else $error("hce_axi4_mgr_chk: AR burst not INCR/full width/<=16 beats/inside 4 KiB");

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i |-> burst_ok(
      awaddr_i[11:0], awlen_i, awsize_i, awburst_i
  ))
  else $error("hce_axi4_mgr_chk: AW burst not INCR/full width/<=16 beats/inside 4 KiB");

  a_ar_attr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arvalid_i |-> {arcache_i, arprot_i, arlock_i, arqos_i} == {4'b0011, 3'b000, 1'b0,
                                                                              4'b0000})
  else $error("hce_axi4_mgr_chk: ARCACHE/ARPROT/ARLOCK/ARQOS not 0011/000/0/0");

  a_aw_attr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   awvalid_i |-> {awcache_i, awprot_i, awlock_i, awqos_i} == {4'b0011, 3'b000, 1'b0,
                                                                              4'b0000})
  else $error("hce_axi4_mgr_chk: AWCACHE/AWPROT/AWLOCK/AWQOS not 0011/000/0/0");

  // ---------------------------------------------------------------------------------------------
  // Transaction tracking (procedural; immediate assertions)
  // ---------------------------------------------------------------------------------------------
  logic ar_hs;
  logic aw_hs;
  logic w_hs;
  logic r_hs;
  logic b_hs;

  assign ar_hs = arvalid_i && arready_i;
  assign aw_hs = awvalid_i && awready_i;
  assign w_hs  = wvalid_i && wready_i;
  assign r_hs  = rvalid_i && rready_i;
  assign b_hs  = bvalid_i && bready_i;

  int unsigned ar_len_q[NUM_IDS][$];  // lengths of outstanding reads per ID, in AR order
  int unsigned r_beat[NUM_IDS];  // beats received of the oldest read per ID
  int unsigned aw_len_q[$];  // AW lengths whose W beats are not complete
  int unsigned aw_id_q[$];
  int unsigned w_ahead_q[$];  // W bursts complete before their AW
  int unsigned w_beat;
  logic [ID_W-1:0] w_done_id;
  int unsigned wr_open[NUM_IDS];  // AW issued, B not yet received
  int unsigned wr_done[NUM_IDS];  // AW and last W seen, B not yet received
  int unsigned rd_class[4];
  int unsigned wr_class[4];

  function automatic int unsigned rd_max(int unsigned cls);
    case (cls)
      0:       return RD_DATA_MAX;
      1:       return RD_DESC_MAX;
      2:       return RD_SPILL_MAX;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned wr_max(int unsigned cls);
    case (cls)
      0:       return WR_DATA_MAX;
      1:       return WR_CPL_MAX;
      2:       return WR_SPILL_MAX;
      default: return 0;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        ar_len_q[i].delete();
        r_beat[i]  = 0;
        wr_open[i] = 0;
        wr_done[i] = 0;
      end
      for (int c = 0; c < 4; c++) begin
        rd_class[c] = 0;
        wr_class[c] = 0;
      end
      aw_len_q.delete();
      aw_id_q.delete();
      w_ahead_q.delete();
      w_beat = 0;
    end else begin
      // Reads
      if (ar_hs) begin
        ar_len_q[arid_i].push_back(int'(arlen_i));
        rd_class[arid_i[ID_W-1-:2]]++;
        a_rd_class_bound :
        assert (rd_class[arid_i[ID_W-1-:2]] <= rd_max(int'(arid_i[ID_W-1-:2])))
        else $error("hce_axi4_mgr_chk: too many outstanding reads of class %0d", arid_i[ID_W-1-:2]);
      end
      if (r_hs) begin
        a_r_outstanding :
        assert (ar_len_q[rid_i].size() != 0)
        else $error("hce_axi4_mgr_chk: R for ID %0d without an outstanding read", rid_i);
        if (ar_len_q[rid_i].size() != 0) begin
          a_r_last :
          assert (rlast_i == (r_beat[rid_i] == ar_len_q[rid_i][0]))
          else
            $error(
                "hce_axi4_mgr_chk: RLAST on beat %0d of a %0d-beat read, ID %0d",
                r_beat[rid_i],
                ar_len_q[rid_i][0] + 1,
                rid_i
            );
          if (rlast_i) begin
            void'(ar_len_q[rid_i].pop_front());
            r_beat[rid_i] = 0;
            rd_class[rid_i[ID_W-1-:2]]--;
          end else begin
            r_beat[rid_i]++;
          end
        end
      end
      // Write address and data: AW first within a cycle, so a W burst that completes in the
      // cycle of its AW finds it.
      if (aw_hs) begin
        wr_open[awid_i]++;
        wr_class[awid_i[ID_W-1-:2]]++;
        a_wr_class_bound :
        assert (wr_class[awid_i[ID_W-1-:2]] <= wr_max(int'(awid_i[ID_W-1-:2])))
        else
          $error("hce_axi4_mgr_chk: too many outstanding writes of class %0d", awid_i[ID_W-1-:2]);
        if (w_ahead_q.size() != 0) begin
          a_w_ahead_len :
          assert (w_ahead_q[0] == int'(awlen_i) + 1)
          else
            $error(
                "hce_axi4_mgr_chk: %0d W beats before an AW of %0d beats", w_ahead_q[0], awlen_i + 1
            );
          void'(w_ahead_q.pop_front());
          wr_done[awid_i]++;
        end else begin
          aw_len_q.push_back(int'(awlen_i));
          aw_id_q.push_back(int'(awid_i));
        end
      end
      if (w_hs) begin
        if (aw_len_q.size() != 0) begin
          a_w_last :
          assert (wlast_i == (w_beat == aw_len_q[0]))
          else
            $error(
                "hce_axi4_mgr_chk: WLAST on beat %0d of a %0d-beat write", w_beat, aw_len_q[0] + 1
            );
        end
        if (wlast_i) begin
          if (aw_len_q.size() != 0) begin
            void'(aw_len_q.pop_front());
            w_done_id = ID_W'(aw_id_q.pop_front());
            wr_done[w_done_id]++;
          end else begin
            w_ahead_q.push_back(w_beat + 1);
          end
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (b_hs) begin
        a_b_outstanding :
        assert (wr_done[bid_i] != 0)
        else $error("hce_axi4_mgr_chk: B for ID %0d without a completed write burst", bid_i);
        if (wr_done[bid_i] != 0) begin
          wr_done[bid_i]--;
          wr_open[bid_i]--;
          wr_class[bid_i[ID_W-1-:2]]--;
        end
      end
    end
  end

  // Write data and strobes are observed for stability only.
  logic unused_chk;
  assign unused_chk = ^{bresp_i, rresp_i, araddr_i[ADDR_W-1:12], awaddr_i[ADDR_W-1:12]};

endmodule
