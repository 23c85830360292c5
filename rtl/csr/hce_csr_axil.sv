// hce_csr_axil: AXI4-Lite subordinate front end of the CSR block.
// Function : AW, W and AR each enter a skid buffer (registered ready). A write executes when
//            its address and data are both at the buffer heads and the B register is free; a
//            read executes when the R register is free. Local registers answer in that cycle
//            (reg_* port; reg_wr_stall_i holds a write back, e.g. a key commit while the key
//            port is busy). Engine-domain addresses go over the CSR crossing as one request at a
//            time, shared by the two paths with alternating priority; the path waits for csr_rsp
//            and answers SLVERR when the response has error set. Writes of the registers held on
//            both sides (INJECT, INJECT_BITS, SCRUB_CTRL) are forwarded and applied locally in
//            the cycle their OKAY response is taken (an INJECT or INJECT_BITS write while
//            !inj_allow_i crosses with no byte strobes); reads of INJECT are forwarded while
//            inj_eng_i. The front end is reset by rst_ni (aresetn only). An engine-only reset
//            is seen through synchronous signals only: the cut window opens with rst_ack_i (the
//            port guard's acknowledge flop, after whose edge the register reset int_rst_ni
//            asserts) and closes three cycles after the release of int_rst_ni, seen through a
//            two-flop synchronizer. Every access whose AW or AR was taken before the window
//            closes (held in a skid buffer, its B or R register occupied meanwhile, or
//            forwarded and cut) answers SLVERR without reaching the registers or the crossing;
//            no request is offered in the window.
// Latency  : local write: AW/W to B 2 cycles; local read: AR to R 2 cycles; one read and one
//            write per cycle sustained. Forwarded: 2 cycles plus the crossing round trip.
// Handshake: AXI4-Lite; csr_req valid/ready (registered valid and payload), csr_rsp valid/ready.
module hce_csr_axil
  import hce_pkg::*;
(
    input  logic                          clk_i,             // aclk
    input  logic                          rst_ni,            // port reset (aresetn only)
    input  logic                          int_rst_ni,        // register reset (either reset)
    input  logic                          rst_ack_i,         // engine reset acknowledged
    // AXI4-Lite subordinate
    input  logic                          s_axil_awvalid_i,  // AW valid
    output logic                          s_axil_awready_o,  // AW ready
    input  logic         [CSR_ADDR_W-1:0] s_axil_awaddr_i,   // AW address
    input  logic                          s_axil_wvalid_i,   // W valid
    output logic                          s_axil_wready_o,   // W ready
    input  logic         [          31:0] s_axil_wdata_i,    // W data
    input  logic         [           3:0] s_axil_wstrb_i,    // W strobes
    output logic                          s_axil_bvalid_o,   // B valid
    input  logic                          s_axil_bready_i,   // B ready
    output logic         [           1:0] s_axil_bresp_o,    // B response
    input  logic                          s_axil_arvalid_i,  // AR valid
    output logic                          s_axil_arready_o,  // AR ready
    input  logic         [CSR_ADDR_W-1:0] s_axil_araddr_i,   // AR address
    output logic                          s_axil_rvalid_o,   // R valid
    input  logic                          s_axil_rready_i,   // R ready
    output logic         [          31:0] s_axil_rdata_o,    // R data
    output logic         [           1:0] s_axil_rresp_o,    // R response
    // Local register port
    output logic                          reg_wr_valid_o,    // write offered this cycle
    output logic         [CSR_ADDR_W-1:0] reg_wr_addr_o,     // write address
    output logic         [          31:0] reg_wr_data_o,     // write data
    output logic         [           3:0] reg_wr_strb_o,     // write strobes
    input  logic                          reg_wr_stall_i,    // write cannot be applied this cycle
    input  logic                          reg_wr_err_i,      // write answers SLVERR
    output logic         [CSR_ADDR_W-1:0] reg_rd_addr_o,     // read address
    input  logic         [          31:0] reg_rd_data_i,     // read data
    input  logic                          reg_rd_err_i,      // read answers SLVERR
    input  logic                          inj_eng_i,         // INJECT target is engine-held
    input  logic                          inj_allow_i,       // injection registers unlocked
    // CSR crossing to the engine domain
    output logic                          csr_req_valid_o,   // request valid
    input  logic                          csr_req_ready_i,   // request ready
    output hce_csr_req_t                  csr_req_o,         // request
    input  logic                          csr_rsp_valid_i,   // response valid
    output logic                          csr_rsp_ready_o,   // response ready
    input  hce_csr_rsp_t                  csr_rsp_i          // response
);

  typedef logic [CSR_ADDR_W-1:0] addr_t;

  typedef enum logic [1:0] {
    FWD_IDLE = 2'd0,  // no request outstanding
    FWD_REQ  = 2'd1,  // request offered on csr_req
    FWD_RSP  = 2'd2   // waiting for csr_rsp
  } fwd_state_e;

  logic                aw_valid;
  logic                aw_pop;
  addr_t               aw_addr;
  logic                w_valid;
  logic                w_pop;
  logic         [35:0] w_payload;
  logic                ar_valid;
  logic                ar_pop;
  addr_t               ar_addr;
  logic                b_valid_q;
  logic         [ 1:0] b_resp_q;
  logic                b_free;
  logic                r_valid_q;
  logic         [31:0] r_data_q;
  logic         [ 1:0] r_resp_q;
  logic                r_free;
  logic                wr_pending;
  logic                wr_fwd;
  logic                wr_local;
  logic                rd_fwd;
  logic                rd_local;
  fwd_state_e          fwd_state_q;
  fwd_state_e          fwd_state_d;
  logic                fwd_owner_wr_q;  // the outstanding request is the write path's
  logic                fwd_last_wr_q;  // the last request started was a write
  logic                fwd_start;
  logic                fwd_pick_wr;
  logic                fwd_done;
  hce_csr_req_t        csr_req_q;
  logic                wr_is_fwd;  // the head write goes over the crossing
  logic                wr_is_dual;  // ... and is applied locally as well
  logic                rd_is_fwd;
  logic                regs_run_s;  // register reset released, synchronized to clk_i
  logic                cut_q;  // cut window, from the cycle after the acknowledge
  logic                rst_seen_q;  // the window has seen the register reset asserted
  logic                cut;  // cut window: the registers are in reset or about to be
  logic         [ 1:0] aw_occ_q;  // writes held in the AW skid buffer
  logic         [ 1:0] aw_occ_d;
  logic         [ 1:0] aw_doom_q;  // of them, taken before the end of the window
  logic         [ 1:0] ar_occ_q;  // reads held in the AR skid buffer
  logic         [ 1:0] ar_occ_d;
  logic         [ 1:0] ar_doom_q;
  logic                wr_doomed;  // the head write answers SLVERR
  logic                rd_doomed;  // the head read answers SLVERR
  logic                wr_cut;  // head write answered SLVERR
  logic                rd_cut;

  // Engine-domain addresses: the key status to context-valid block, and the engine window.
  function automatic logic is_fwd(addr_t addr);
    return ((addr >= addr_t'(REG_KEY_STATUS)) && (addr <= addr_t'(REG_CTX_VALID_HI + 3))) ||
           (addr >= addr_t'(ENG_REG_BASE));
  endfunction

  // Injection registers (dual): locked writes cross with no byte strobes.
  function automatic logic is_inj(addr_t addr);
    logic [CSR_ADDR_W-3:0] w;
    w = addr[CSR_ADDR_W-1:2];
    return (w == (CSR_ADDR_W - 2)'(REG_INJECT >> 2)) ||
           (w == (CSR_ADDR_W - 2)'(REG_INJECT_BITS >> 2));
  endfunction

  // Registers held on both sides: the engine copy and the CSR block's copy.
  function automatic logic is_dual(addr_t addr);
    logic [CSR_ADDR_W-3:0] w;
    w = addr[CSR_ADDR_W-1:2];
    return (w == (CSR_ADDR_W - 2)'(REG_INJECT >> 2)) ||
           (w == (CSR_ADDR_W - 2)'(REG_INJECT_BITS >> 2)) ||
           (w == (CSR_ADDR_W - 2)'(REG_SCRUB_CTRL >> 2));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register reset seen from the port. The register reset asserts asynchronously just after the
  // clock edge at which the port guard's acknowledge flop rises, so no port register may take
  // a value from the registers or the crossing from that edge on. The window therefore opens
  // with rst_ack_i itself (a flop output of this clock), and the asynchronous reset is only
  // observed through the two-flop synchronizer: it closes once the synchronized register reset
  // has been seen asserted and then released, three cycles after the release. An aresetn
  // resets the front end into the window (both resets assert together).
  // ---------------------------------------------------------------------------------------------
  hce_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_regs_run_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (int_rst_ni),
      .q_o   (regs_run_s)
  );

  assign cut = rst_ack_i || cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q      <= 1'b1;
      rst_seen_q <= 1'b1;
    end else begin
      cut_q <= rst_ack_i || (cut_q && !(rst_seen_q && regs_run_s));
      if (!cut) begin
        rst_seen_q <= 1'b0;
      end else if (!regs_run_s) begin
        rst_seen_q <= 1'b1;
      end
    end
  end

  // Accesses taken before the window closes: at its end every AW and AR held in the skid
  // buffers is counted as doomed, and the next that many heads answer SLVERR, so an access that
  // waited for its B or R register through the whole window does not run after the release.
  assign aw_occ_d = aw_occ_q + 2'(s_axil_awvalid_i && s_axil_awready_o) - 2'(aw_pop);
  assign ar_occ_d = ar_occ_q + 2'(s_axil_arvalid_i && s_axil_arready_o) - 2'(ar_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_occ_q  <= '0;
      ar_occ_q  <= '0;
      aw_doom_q <= '0;
      ar_doom_q <= '0;
    end else begin
      aw_occ_q <= aw_occ_d;
      ar_occ_q <= ar_occ_d;
      if (cut) begin
        aw_doom_q <= aw_occ_d;
        ar_doom_q <= ar_occ_d;
      end else begin
        aw_doom_q <= aw_doom_q - 2'(aw_pop && (aw_doom_q != '0));
        ar_doom_q <= ar_doom_q - 2'(ar_pop && (ar_doom_q != '0));
      end
    end
  end

  assign wr_doomed = cut || (aw_doom_q != '0);
  assign rd_doomed = cut || (ar_doom_q != '0);

  // ---------------------------------------------------------------------------------------------
  // Input skid buffers
  // ---------------------------------------------------------------------------------------------
  hce_skid_buf #(
      .WIDTH(CSR_ADDR_W)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axil_awvalid_i),
      .in_ready_o (s_axil_awready_o),
      .in_data_i  (s_axil_awaddr_i),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_addr)
  );

  hce_skid_buf #(
      .WIDTH(36)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axil_wvalid_i),
      .in_ready_o (s_axil_wready_o),
      .in_data_i  ({s_axil_wstrb_i, s_axil_wdata_i}),
      .out_valid_o(w_valid),
      .out_ready_i(w_pop),
      .out_data_o (w_payload)
  );

  hce_skid_buf #(
      .WIDTH(CSR_ADDR_W)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axil_arvalid_i),
      .in_ready_o (s_axil_arready_o),
      .in_data_i  (s_axil_araddr_i),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Path decisions
  // ---------------------------------------------------------------------------------------------
  assign b_free = !b_valid_q || s_axil_bready_i;
  assign r_free = !r_valid_q || s_axil_rready_i;
  assign wr_pending = aw_valid && w_valid;
  assign wr_is_dual = is_dual(aw_addr);
  assign wr_is_fwd = is_fwd(aw_addr) || wr_is_dual;
  assign rd_is_fwd = is_fwd(
      ar_addr
  ) || (({ar_addr[CSR_ADDR_W-1:2], 2'b00} == addr_t'(REG_INJECT)) && inj_eng_i);
  assign wr_cut = wr_pending && b_free && wr_doomed;
  assign rd_cut = ar_valid && r_free && rd_doomed;
  assign wr_fwd = wr_pending && wr_is_fwd && !wr_doomed;
  assign wr_local = wr_pending && !wr_is_fwd && b_free && !reg_wr_stall_i && !wr_doomed;
  assign rd_fwd = ar_valid && rd_is_fwd && !rd_doomed;
  assign rd_local = ar_valid && !rd_is_fwd && r_free && !rd_doomed;

  // A dual write reaches the register port in the cycle its OKAY response is taken.
  assign reg_wr_valid_o  = (wr_pending && !wr_is_fwd && b_free && !wr_doomed) ||
      (fwd_done && fwd_owner_wr_q && wr_is_dual && !csr_rsp_i.error);
  assign reg_wr_addr_o = aw_addr;
  assign reg_wr_data_o = w_payload[31:0];
  assign reg_wr_strb_o = w_payload[35:32];
  assign reg_rd_addr_o = ar_addr;

  // ---------------------------------------------------------------------------------------------
  // Forwarding over the CSR crossing: one request outstanding
  // ---------------------------------------------------------------------------------------------
  assign fwd_pick_wr = wr_fwd && (!rd_fwd || !fwd_last_wr_q);
  assign fwd_start = (fwd_state_q == FWD_IDLE) && (wr_fwd || rd_fwd);
  assign csr_rsp_ready_o = (fwd_state_q == FWD_RSP) && !cut && (fwd_owner_wr_q ? b_free : r_free);
  assign fwd_done = csr_rsp_valid_i && csr_rsp_ready_o;

  // A register reset abandons the outstanding request: the crossing is reset with the
  // registers, so its response never comes; the owner path answers SLVERR (wr_cut, rd_cut).
  always_comb begin
    fwd_state_d = fwd_state_q;
    unique case (fwd_state_q)
      FWD_IDLE: if (fwd_start) fwd_state_d = FWD_REQ;
      FWD_REQ:  if (csr_req_valid_o && csr_req_ready_i) fwd_state_d = FWD_RSP;
      FWD_RSP:  if (fwd_done) fwd_state_d = FWD_IDLE;
      default:  fwd_state_d = FWD_IDLE;
    endcase
    if (cut) begin
      fwd_state_d = FWD_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_state_q    <= FWD_IDLE;
      fwd_owner_wr_q <= 1'b0;
      fwd_last_wr_q  <= 1'b0;
    end else begin
      fwd_state_q <= fwd_state_d;
      if (fwd_start) begin
        fwd_owner_wr_q <= fwd_pick_wr;
        fwd_last_wr_q  <= fwd_pick_wr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_start) begin
      csr_req_q.addr <= fwd_pick_wr ? aw_addr : ar_addr;
      csr_req_q.write <= fwd_pick_wr;
      csr_req_q.wdata <= fwd_pick_wr ? w_payload[31:0] : '0;
      csr_req_q.wstrb <= (fwd_pick_wr && (inj_allow_i || !is_inj(aw_addr))) ? w_payload[35:32] : '0;
    end
  end

  assign csr_req_valid_o = (fwd_state_q == FWD_REQ) && !cut;
  assign csr_req_o       = csr_req_q;

  // ---------------------------------------------------------------------------------------------
  // Write response
  // ---------------------------------------------------------------------------------------------
  assign aw_pop          = wr_local || wr_cut || (fwd_done && fwd_owner_wr_q);
  assign w_pop           = aw_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= AXI_RESP_OKAY;
    end else if (aw_pop) begin
      b_valid_q <= 1'b1;
      if (wr_cut) begin
        b_resp_q <= AXI_RESP_SLVERR;
      end else if (wr_local) begin
        b_resp_q <= reg_wr_err_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        b_resp_q <= (csr_rsp_i.error || (wr_is_dual && reg_wr_err_i)) ? AXI_RESP_SLVERR :
            AXI_RESP_OKAY;
      end
    end else if (s_axil_bready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;

  // ---------------------------------------------------------------------------------------------
  // Read response
  // ---------------------------------------------------------------------------------------------
  assign ar_pop = rd_local || rd_cut || (fwd_done && !fwd_owner_wr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= AXI_RESP_OKAY;
    end else if (ar_pop) begin
      r_valid_q <= 1'b1;
      if (rd_cut) begin
        r_resp_q <= AXI_RESP_SLVERR;
      end else if (rd_local) begin
        r_resp_q <= reg_rd_err_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        r_resp_q <= csr_rsp_i.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end else if (s_axil_rready_i) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_pop) begin
      r_data_q <= rd_cut ? '0 : (rd_local ? reg_rd_data_i : csr_rsp_i.rdata);
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;

endmodule
